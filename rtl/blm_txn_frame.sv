// Transaction framer

module blm_txn_frame
  import blm_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        flush,
    input  stream_t     rebuild_frame_stream,
    input  logic        check_frame_take,
    output logic        frame_rebuild_ready,
    output frame_beat_t frame_check_beat,
    output logic        frame_check_evict,
    output frame_stat_t frame_regs_stat,
    output event_t      frame_event
);

  // Slot grid: slot i of beat b holds payload dword 16b + i - 2, so slot 0 takes its first two
  // bytes from the previous beat
  localparam int unsigned HalfSlots = FrameSlots / 2;
  localparam int unsigned PosW = 7;
  localparam int unsigned SlotW = $clog2(FrameSlots);
  localparam int unsigned HalfW = $clog2(HalfSlots);
  localparam int unsigned CountW = $clog2(FrameSlots + 1);
  localparam int unsigned AfterBits = HalfSlots * (HalfSlots - 1) / 2;
  localparam int unsigned StartW = 6;
  localparam int unsigned SkidDepth = FramePlaces - 2;
  localparam int unsigned SkidW = $clog2(SkidDepth + 1);
  localparam int unsigned HeldW = $clog2(FramePlaces + 1);
  localparam int unsigned LeadBytes = 4 - PayloadFirst % 4;
  localparam int unsigned FirstSlot = (PayloadFirst + LeadBytes) / 4;
  localparam int unsigned LastSlots = PayloadDwords + FirstSlot - (BeatsPerFlit - 1) * FrameSlots;
  localparam logic [StartW-1:0] LastStart = StartW'(PayloadDwords - 1);

  if (FrameSlots * 4 != BeatBytes || LastSlots > FrameSlots) begin : g_bad_grid
    $error("blm_txn_frame: the slot grid does not fit the beat");
  end
  if (SkidDepth != 2) begin : g_bad_skid
    $error("blm_txn_frame: the skid holds two beats, not %0d", SkidDepth);
  end

  typedef logic [PosW-1:0] pos_t;

  typedef enum logic [1:0] {
    FRAME_BLIND,
    FRAME_EMIT,
    FRAME_COUNT
  } frame_mode_e;

  // Data dwords behind a header, from its first byte (ttype and len_m1)
  function automatic pos_t data_dwords(input logic [7:0] lead);
    txn_type_e ttype;
    ttype = txn_type_e'(lead[7:6]);
    if (ttype == TXN_WRITE || ttype == TXN_COMPLETION) begin
      return pos_t'(lead[5:0]) + pos_t'(1);
    end
    return '0;
  endfunction

  function automatic pos_t beat_slots(input beat_idx_t idx);
    unique case (idx)
      2'd0: return pos_t'(FrameSlots - FirstSlot);
      2'd3: return pos_t'(LastSlots);
      default: return pos_t'(FrameSlots);
    endcase
  endfunction

  // Keep only the slots after each entry, because the entry itself is always a header and the
  // slots before it never are
  function automatic int unsigned after_index(input int unsigned row, input int unsigned slot);
    return row * (2 * HalfSlots - row - 1) / 2 + slot - row - 1;
  endfunction

  // Input beat and skid
  logic                                         marker_in;
  stream_t                                      source;
  logic        [      SkidW-1:0]                skid_count_q;
  logic        [      SkidW-1:0]                skid_count_d;
  logic                                         skid_any;
  logic                                         skid_full;
  logic                                         skid_push;
  logic                                         skid_pop;
  logic                                         skid_head_load;
  logic                                         skid_tail_load;
  logic                                         skid_head_clk;
  logic                                         skid_tail_clk;
  stream_t                                      skid_head_q;
  stream_t                                      skid_tail_q;
  logic                                         s1_load;
  logic                                         s1_free;
  logic                                         s1_move;
  logic                                         s1_clk;
  logic        [LeadBytes*8-1:0]                lead_bytes_q;
  dword_t      [ FrameSlots-1:0]                slot_word;
  pos_t        [ FrameSlots-1:0]                slot_next;
  pos_t                                         beat_limit;
  logic        [  HalfSlots-1:0][HalfSlots-1:0] low_found;
  pos_t        [  HalfSlots-1:0]                low_exit;
  logic        [  HalfSlots-1:0][HalfSlots-1:0] high_found;
  pos_t        [  HalfSlots-1:0]                high_exit;

  // Chain tables of the beat
  logic                                         s1_valid_q;
  logic                                         s1_marker_q;
  beat_idx_t                                    s1_idx_q;
  seq_t                                         s1_seq_q;
  ts_t                                          s1_ts_q;
  logic        [     StartW-1:0]                s1_start_q;
  dword_t      [ FrameSlots-1:0]                s1_word_q;
  logic        [  AfterBits-1:0]                s1_low_after_q;
  logic        [  HalfSlots-1:0]                s1_low_rises_q;
  pos_t        [  HalfSlots-1:0]                s1_low_exit_q;
  logic        [  AfterBits-1:0]                s1_high_after_q;
  logic        [  HalfSlots-1:0][HalfSlots-1:0] low_rows;
  logic        [  HalfSlots-1:0][HalfSlots-1:0] high_rows;
  pos_t        [  HalfSlots-1:0]                s1_high_exit_q;

  // Position
  logic                                         s1_beat;
  logic                                         s1_first;
  logic                                         s1_last;
  logic                                         synced;
  frame_mode_e                                  mode_q;
  logic                                         error_q;
  pos_t                                         remain_q;
  pos_t                                         remain_next;
  pos_t                                         remain_entry;
  pos_t                                         slots_here;
  pos_t                                         limit_here;
  logic                                         start_ok;
  logic        [     StartW-1:0]                start_expected;
  logic                                         mismatch;
  frame_mode_e                                  mode;
  logic                                         flit_error;
  logic                                         entry_here;
  logic        [      SlotW-1:0]                entry;
  logic        [      HalfW-1:0]                entry_half;
  logic        [      HalfW-1:0]                rise_half;
  logic        [ FrameSlots-1:0]                found;
  pos_t                                         chain_exit;
  logic        [ FrameSlots-1:0]                nop;

  // Output
  logic                                         s2_clk;
  logic                                         s2_show;
  logic                                         s2_leave;
  logic                                         s2_valid_d;
  logic                                         s2_valid_q;
  logic                                         s2_new_q;
  ts_t                                          s2_ts_q;
  logic        [      HeldW-1:0]                held_next;
  logic                                         ready_q;
  logic                                         s2_flit_end_q;
  logic                                         s2_gap_q;
  logic                                         s2_error_q;
  logic                                         s2_emit_q;
  logic                                         s2_count_q;
  seq_t                                         s2_seq_q;
  logic        [ FrameSlots-1:0]                s2_found_q;
  dword_t      [ FrameSlots-1:0]                s2_word_n_q;
  logic        [     CountW-1:0]                found_count;
  frame_stat_t                                  stat_q;

  //--------------------------------------------------------------------------------------------
  // Chain tables, built as the beat arrives
  //--------------------------------------------------------------------------------------------

  assign marker_in = source.valid && source.kind == STREAM_GAP;

  // Move the pipeline. The output leaves when the checker takes it or on an eviction, the first
  // stage moves on behind it, and the skid refills the first stage before the stream does.
  assign s2_leave = s2_valid_q && (check_frame_take || frame_check_evict);
  assign s1_move = s1_valid_q && (!s2_valid_q || s2_leave);
  assign s1_free = !s1_valid_q || s1_move;
  assign source = skid_any ? skid_head_q : rebuild_frame_stream;
  assign s1_load = source.valid && s1_free;

  // Queue stream beats that the first stage cannot take, head first
  assign skid_any = skid_count_q != '0;
  assign skid_full = skid_count_q == SkidW'(SkidDepth);
  assign skid_pop = skid_any && s1_free;
  assign skid_push = rebuild_frame_stream.valid && (skid_any || !s1_free);
  assign skid_count_d = skid_count_q + SkidW'(skid_push) - SkidW'(skid_pop);
  assign skid_head_load = (skid_push && (!skid_any || (!skid_full && skid_pop))) ||
      (skid_full && skid_pop);
  assign skid_tail_load = skid_push && ((!skid_full && skid_any && !skid_pop) || skid_full);

  // Evict the output when the stream brings a beat into a full framer. Only a release that went
  // ahead without the ready can do that.
  assign frame_check_evict = skid_full && rebuild_frame_stream.valid && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q <= '0;
    end else if (flush) begin
      skid_count_q <= '0;
    end else begin
      skid_count_q <= skid_count_d;
    end
  end

  blm_clock_gate u_skid_head_gate (
      .clk    (clk),
      .en     (skid_head_load),
      .test_en(1'b0),
      .gclk   (skid_head_clk)
  );

  blm_clock_gate u_skid_tail_gate (
      .clk    (clk),
      .en     (skid_tail_load),
      .test_en(1'b0),
      .gclk   (skid_tail_clk)
  );

  always_ff @(posedge skid_head_clk) begin
    skid_head_q <= skid_full ? skid_tail_q : rebuild_frame_stream;
  end

  always_ff @(posedge skid_tail_clk) begin
    skid_tail_q <= rebuild_frame_stream;
  end

  // Cut the beat into slots, first byte most significant
  always_comb begin
    for (int slot = 0; slot < FrameSlots; slot++) begin
      for (int part = 0; part < 4; part++) begin
        if (4 * slot + part < LeadBytes) begin
          slot_word[slot][31-8*part-:8] = lead_bytes_q[8*part+:8];
        end else begin
          slot_word[slot][31-8*part-:8] = source.data[8*(4*slot+part-LeadBytes)+:8];
        end
      end
      slot_next[slot] = pos_t'(slot + 1) + data_dwords(slot_word[slot][31:24]);
    end
  end

  // Follow the header chains of both halves from every entry slot
  assign beat_limit = (source.idx == 2'(BeatsPerFlit - 1)) ? pos_t'(LastSlots) :
      pos_t'(FrameSlots);

  blm_txn_frame_chain #(
      .Slots(HalfSlots),
      .Base (0),
      .PosW (PosW)
  ) u_low_chain (
      .slot_next  (slot_next[HalfSlots-1:0]),
      .limit      (pos_t'(HalfSlots)),
      .entry_found(low_found),
      .entry_exit (low_exit)
  );

  blm_txn_frame_chain #(
      .Slots(HalfSlots),
      .Base (HalfSlots),
      .PosW (PosW)
  ) u_high_chain (
      .slot_next  (slot_next[FrameSlots-1:HalfSlots]),
      .limit      (beat_limit),
      .entry_found(high_found),
      .entry_exit (high_exit)
  );

  // Track beats and markers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s1_marker_q <= 1'b0;
    end else if (flush) begin
      s1_valid_q  <= 1'b0;
      s1_marker_q <= 1'b0;
    end else if (s1_free) begin
      s1_valid_q  <= source.valid;
      s1_marker_q <= marker_in;
    end
  end

  // Register the beat and its tables on a clock gated by the load. A marker's zero data lands
  // here too, which is harmless because markers come only between flits.
  blm_clock_gate u_s1_gate (
      .clk    (clk),
      .en     (s1_load),
      .test_en(1'b0),
      .gclk   (s1_clk)
  );

  always_ff @(posedge s1_clk) begin
    s1_idx_q   <= source.idx;
    s1_seq_q   <= source.seq;
    s1_ts_q    <= source.ts;
    s1_start_q <= hdr_from_beat(source.data).start;
    s1_word_q  <= slot_word;
    for (int row = 0; row < HalfSlots; row++) begin
      for (int slot = row + 1; slot < HalfSlots; slot++) begin
        s1_low_after_q[after_index(row, slot)]  <= low_found[row][slot];
        s1_high_after_q[after_index(row, slot)] <= high_found[row][slot];
      end
    end
    s1_low_exit_q  <= low_exit;
    s1_high_exit_q <= high_exit;
    for (int slot = 0; slot < HalfSlots; slot++) begin
      s1_low_rises_q[slot] <= low_exit[slot] < beat_limit;
    end

    // Keep the tail of the beat for the dword that straddles into the next
    lead_bytes_q <= source.data[8*(BeatBytes-LeadBytes)+:8*LeadBytes];
  end

  //--------------------------------------------------------------------------------------------
  // Position, one beat per cycle
  //--------------------------------------------------------------------------------------------

  // Decode the beat in hand
  assign s1_beat = s1_valid_q && !s1_marker_q;
  assign s1_first = s1_beat && s1_idx_q == '0;
  assign s1_last = s1_beat && s1_idx_q == 2'(BeatsPerFlit - 1);

  // Compare the carried position with the start offset at the flit boundary
  assign start_ok = s1_start_q <= LastStart;
  assign start_expected = (remain_q <= pos_t'(LastStart)) ? remain_q[StartW-1:0] : StartNone;
  assign synced = mode_q == FRAME_EMIT;
  assign mismatch = s1_first && synced && s1_start_q != start_expected;

  // Decide whether the flit's headers are reported, counted or lost
  always_comb begin
    mode = mode_q;
    if (s1_first) begin
      if (mismatch) begin
        mode = start_ok ? FRAME_COUNT : FRAME_BLIND;
      end else if (start_ok || synced) begin
        mode = FRAME_EMIT;
      end else begin
        mode = FRAME_BLIND;
      end
    end
  end

  assign flit_error = s1_first ? mismatch : error_q;

  // Enter the beat from the start offset at beat 0, else from the carried position
  assign remain_entry = (s1_first && start_ok) ? pos_t'(s1_start_q) : remain_q;
  assign slots_here = beat_slots(s1_idx_q);
  assign limit_here = (s1_idx_q == 2'(BeatsPerFlit - 1)) ? pos_t'(LastSlots) : pos_t'(FrameSlots);
  assign entry_here = remain_entry < slots_here;
  assign entry = SlotW'(remain_entry) + ((s1_idx_q == '0) ? SlotW'(FirstSlot) : '0);
  assign entry_half = entry[HalfW-1:0];
  assign rise_half = s1_low_exit_q[entry_half][HalfW-1:0];

  // Rebuild the header rows of every entry
  always_comb begin
    for (int row = 0; row < HalfSlots; row++) begin
      for (int slot = 0; slot < HalfSlots; slot++) begin
        if (slot == row) begin
          low_rows[row][slot]  = 1'b1;
          high_rows[row][slot] = 1'b1;
        end else if (slot > row) begin
          low_rows[row][slot]  = s1_low_after_q[after_index(row, slot)];
          high_rows[row][slot] = s1_high_after_q[after_index(row, slot)];
        end else begin
          low_rows[row][slot]  = 1'b0;
          high_rows[row][slot] = 1'b0;
        end
      end
    end
  end

  // Select the chain of the entry slot, through the high half when the low half leads into it
  always_comb begin
    found = '0;
    chain_exit = s1_low_exit_q[entry_half];
    if (entry[SlotW-1]) begin
      found = {high_rows[entry_half], HalfSlots'(0)};
      chain_exit = s1_high_exit_q[entry_half];
    end else if (s1_low_rises_q[entry_half]) begin
      found = {high_rows[rise_half], low_rows[entry_half]};
      chain_exit = s1_high_exit_q[rise_half];
    end else begin
      found = {HalfSlots'(0), low_rows[entry_half]};
    end
    if (!entry_here) begin
      found = '0;
    end
  end

  assign remain_next = entry_here ? chain_exit - limit_here : remain_entry - slots_here;

  // Leave out NOPs
  always_comb begin
    for (int slot = 0; slot < FrameSlots; slot++) begin
      nop[slot] = s1_word_q[slot] == NopDword;
    end
  end

  // Update the position. A marker or a mismatch loses it until the next flit's start offset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q   <= FRAME_BLIND;
      error_q  <= 1'b0;
      remain_q <= '0;
    end else if (flush) begin
      mode_q   <= FRAME_BLIND;
      error_q  <= 1'b0;
      remain_q <= '0;
    end else if (s1_move && s1_marker_q) begin
      mode_q  <= FRAME_BLIND;
      error_q <= 1'b0;
    end else if (s1_move) begin
      remain_q <= remain_next;
      if (s1_first) begin
        mode_q  <= mode;
        error_q <= mismatch;
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Output
  //--------------------------------------------------------------------------------------------

  // Hold the output until it leaves, and take the first stage behind it
  assign s2_valid_d = s1_move || (s2_valid_q && !s2_leave);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_new_q <= 1'b0;
      s2_flit_end_q <= 1'b0;
      s2_gap_q <= 1'b0;
      s2_error_q <= 1'b0;
      s2_emit_q <= 1'b0;
      s2_count_q <= 1'b0;
    end else if (flush) begin
      s2_valid_q <= 1'b0;
      s2_new_q <= 1'b0;
      s2_flit_end_q <= 1'b0;
      s2_gap_q <= 1'b0;
      s2_error_q <= 1'b0;
      s2_emit_q <= 1'b0;
      s2_count_q <= 1'b0;
    end else begin
      s2_valid_q <= s2_valid_d;
      s2_new_q <= s1_move;
      if (s1_move) begin
        s2_flit_end_q <= s1_last;
        s2_gap_q <= s1_marker_q || mismatch;
        s2_error_q <= s1_last && flit_error;
        s2_emit_q <= s1_beat && mode == FRAME_EMIT;
        s2_count_q <= s1_beat && mode == FRAME_COUNT;
      end
    end
  end

  // Keep the words inverted here, so that with the library's inverting flops neither this stage
  // nor the output needs an inverter per bit
  blm_clock_gate u_s2_gate (
      .clk    (clk),
      .en     (s1_move),
      .test_en(1'b0),
      .gclk   (s2_clk)
  );

  always_ff @(posedge s2_clk) begin
    s2_seq_q <= s1_seq_q;
    s2_ts_q <= s1_ts_q;
    s2_found_q <= found & ~nop;
    s2_word_n_q <= ~s1_word_q;
  end

  // Show nothing in a flush cycle, so what leaves matches what is counted
  assign s2_show = s2_valid_q && !flush;

  assign frame_check_beat = '{
          valid: s2_show,
          flit_end: s2_flit_end_q && s2_show,
          gap: s2_gap_q && s2_show,
          seq: s2_seq_q,
          ts: s2_ts_q,
          hdr_valid: (s2_emit_q && s2_show) ? s2_found_q : '0,
          hdr: ~s2_word_n_q
      };

  // Raise the ready when the beats held after this cycle, one that may be on its way and one
  // more all fit in the framer
  assign held_next = HeldW'(skid_count_d) + HeldW'(s1_free ? source.valid : s1_valid_q) +
      HeldW'(s2_valid_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b1;
    end else if (flush) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= (held_next + HeldW'(ready_q)) < HeldW'(FramePlaces);
    end
  end

  assign frame_rebuild_ready = ready_q;

  // Report a framing error with its flit's arrival time
  always_comb begin
    frame_event = '0;
    if (s2_new_q && s2_error_q && s2_show) begin
      frame_event.valid = 1'b1;
      frame_event.code = EV_FRAMING_ERROR;
      frame_event.dir = Dir;
      frame_event.seq = s2_seq_q;
      frame_event.count = 8'd1;
      frame_event.ts = s2_ts_q;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Statistics
  //--------------------------------------------------------------------------------------------

  // Count what was first shown a cycle earlier
  always_comb begin
    found_count = '0;
    for (int slot = 0; slot < FrameSlots; slot++) begin
      found_count += CountW'(s2_found_q[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else if (flush) begin
      stat_q <= '0;
    end else begin
      stat_q.headers <= (s2_new_q && s2_emit_q) ? found_count : '0;
      stat_q.skipped <= (s2_new_q && s2_count_q) ? found_count : '0;
      stat_q.framing_error <= s2_new_q && s2_error_q;
    end
  end

  assign frame_regs_stat = stat_q;

  // The stream's gap length, reason and status are not needed to frame
  logic unused_inputs;
  assign unused_inputs = ^{source.count, source.reason, source.status};

endmodule
