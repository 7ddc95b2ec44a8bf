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
    input  ts_t         rebuild_frame_bound,
    input  logic        check_frame_take,
    output logic        frame_rebuild_ready,
    output frame_beat_t frame_check_beat,
    output logic        frame_check_evict,
    output order_t      frame_check_bound,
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
  localparam int unsigned StartW = 6;
  localparam int unsigned Places = 3;
  localparam int unsigned HeldW = $clog2(Places + 2);
  localparam int unsigned LeadBytes = 4 - PayloadFirst % 4;
  localparam int unsigned FirstSlot = (PayloadFirst + LeadBytes) / 4;
  localparam int unsigned LastSlots = PayloadDwords + FirstSlot - (BeatsPerFlit - 1) * FrameSlots;
  localparam logic [StartW-1:0] LastStart = StartW'(PayloadDwords - 1);

  if (FrameSlots * 4 != BeatBytes || LastSlots > FrameSlots) begin : g_bad_grid
    $error("blm_txn_frame: the slot grid does not fit the beat");
  end

  typedef logic [PosW-1:0] pos_t;

  typedef enum logic [1:0] {
    FRAME_BLIND,
    FRAME_EMIT,
    FRAME_COUNT
  } frame_mode_e;

  // A framed item as it waits for the checker
  typedef struct packed {
    logic                        flit_end;
    logic                        gap;
    logic                        error;
    logic                        emit;
    logic                        count;
    seq_t                        seq;
    ts_t                         ts;
    order_t                      ot;
    logic [FrameSlots-1:0]       found;
    logic [FrameSlots-1:0][31:0] word;
  } framed_t;

  // Data dwords behind a header, from its first byte (ttype and len_m1)
  function automatic pos_t data_dwords(input logic [7:0] lead);
    txn_type_e ttype;
    pos_t      dwords;
    ttype  = txn_type_e'(lead[7:6]);
    dwords = '0;
    if (ttype == TXN_WRITE || ttype == TXN_COMPLETION) begin
      dwords = pos_t'(lead[5:0]) + pos_t'(1);
    end
    return dwords;
  endfunction

  // Header chains of half a beat, from every entry slot of the half
  typedef struct packed {
    logic [HalfSlots-1:0][HalfSlots-1:0] found;
    pos_t [HalfSlots-1:0]                exit;
  } chain_t;

  function automatic chain_t follow_chain(input pos_t [HalfSlots-1:0] next, input pos_t limit,
                                          input int unsigned base);
    chain_t                              chain;
    logic   [HalfSlots-1:0][HalfSlots-1:0] hop;
    logic   [HalfSlots-1:0]                in_half;
    logic   [HalfSlots-1:0]                leaves;

    // Decode where each header's successor lands
    for (int slot = 0; slot < HalfSlots; slot++) begin
      in_half[slot] = pos_t'(base + slot) < limit;
      leaves[slot]  = next[slot] >= limit;
      for (int target = 0; target < HalfSlots; target++) begin
        hop[slot][target] = (target > slot) && (next[slot] == pos_t'(base + target));
      end
    end

    // Follow the chain from every entry slot. Exactly one header of a chain has its successor
    // outside the half.
    chain = '0;
    for (int entry = 0; entry < HalfSlots; entry++) begin
      for (int slot = entry; slot < HalfSlots; slot++) begin
        if (slot == entry) begin
          chain.found[entry][slot] = in_half[slot];
        end else begin
          for (int from = entry; from < slot; from++) begin
            chain.found[entry][slot] |= chain.found[entry][from] && hop[from][slot];
          end
          chain.found[entry][slot] &= in_half[slot];
        end
      end
      for (int slot = entry; slot < HalfSlots; slot++) begin
        chain.exit[entry] |= {PosW{chain.found[entry][slot] && leaves[slot]}} & next[slot];
      end
    end
    return chain;
  endfunction

  // Reset
  logic                                         rst_local_n;

  // Arriving item
  logic                                         arrive;
  logic        [LeadBytes*8-1:0]                lead_bytes_q;
  dword_t      [ FrameSlots-1:0]                slot_word;
  pos_t        [ FrameSlots-1:0]                slot_next;
  pos_t                                         beat_limit;
  chain_t                                       low_chain;
  chain_t                                       high_chain;
  logic        [  HalfSlots-1:0][HalfSlots-1:0] low_found;
  pos_t        [  HalfSlots-1:0]                low_exit;
  logic        [  HalfSlots-1:0][HalfSlots-1:0] high_found;
  pos_t        [  HalfSlots-1:0]                high_exit;

  // Position
  logic                                         item_beat;
  logic                                         item_first;
  logic                                         item_last;
  logic        [     StartW-1:0]                item_start;
  logic                                         synced;
  frame_mode_e                                  mode_q;
  logic                                         error_q;
  pos_t                                         remain_q;
  pos_t                                         exit_q;
  pos_t                                         passed_q;
  pos_t                                         exit_next;
  pos_t                                         passed_next;
  pos_t                                         remain_entry;
  pos_t                                         slots_here;
  logic                                         start_ok;
  logic        [     StartW-1:0]                start_expected;
  logic                                         mismatch;
  frame_mode_e                                  mode;
  logic                                         flit_error;
  logic                                         entry_here;
  logic        [      SlotW-1:0]                entry;
  logic        [      HalfW-1:0]                entry_half;
  logic        [      HalfW-1:0]                rise_half;
  logic                                         low_rises;
  logic        [ FrameSlots-1:0]                found;
  pos_t                                         chain_exit;
  logic        [ FrameSlots-1:0]                nop;
  framed_t                                      framed;

  // Places
  logic        [     Places-1:0]                place_load;
  logic        [     Places-1:0]                place_clk;
  framed_t     [     Places-1:0]                place_item;
  logic        [     Places-1:0]                read_q;
  logic        [     Places-1:0]                write_q;
  logic        [     Places-1:0]                behind;
  logic        [      HeldW-1:0]                held_q;
  logic        [      HeldW-1:0]                held_d;
  logic                                         full;
  logic                                         leave;
  logic                                         shown_q;
  logic                                         show;
  logic                                         show_new;
  framed_t                                      head;
  order_t                                       behind_ot;
  logic                                         ready_q;
  logic        [     CountW-1:0]                found_count;
  frame_stat_t                                  stat_q;

  // Release the reset on this unit's own clock tree
  blm_sync #(
      .STAGES(2)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_local_n)
  );

  //--------------------------------------------------------------------------------------------
  // Header chains of the arriving beat
  //--------------------------------------------------------------------------------------------

  assign arrive = rebuild_frame_stream.valid && !flush;

  // Cut the beat into slots, first byte most significant
  always_comb begin
    for (int slot = 0; slot < FrameSlots; slot++) begin
      for (int part = 0; part < 4; part++) begin
        if (4 * slot + part < LeadBytes) begin
          slot_word[slot][31-8*part-:8] = lead_bytes_q[8*part+:8];
        end else begin
          slot_word[slot][31-8*part-:8] = rebuild_frame_stream.data[8*(4*slot+part-LeadBytes)+:8];
        end
      end
      slot_next[slot] = pos_t'(slot + 1) + data_dwords(slot_word[slot][31:24]);
    end
  end

  // Follow the chains of both halves from every entry slot
  assign beat_limit = (rebuild_frame_stream.idx == 2'(BeatsPerFlit - 1)) ? pos_t'(LastSlots) :
      pos_t'(FrameSlots);

  assign low_chain  = follow_chain(slot_next[HalfSlots-1:0], pos_t'(HalfSlots), 0);
  assign high_chain = follow_chain(slot_next[FrameSlots-1:HalfSlots], beat_limit, HalfSlots);
  assign low_found  = low_chain.found;
  assign low_exit   = low_chain.exit;
  assign high_found = high_chain.found;
  assign high_exit  = high_chain.exit;

  //--------------------------------------------------------------------------------------------
  // Position
  //--------------------------------------------------------------------------------------------

  // Decode the arriving item
  assign item_beat = rebuild_frame_stream.valid && rebuild_frame_stream.kind == STREAM_FLIT;
  assign item_first = item_beat && rebuild_frame_stream.idx == '0;
  assign item_last = item_beat && rebuild_frame_stream.idx == 2'(BeatsPerFlit - 1);
  assign item_start = hdr_from_beat(rebuild_frame_stream.data).start;

  // Compare the carried position with the start offset at the flit boundary
  assign start_ok = item_start <= LastStart;
  assign start_expected = (remain_q <= pos_t'(LastStart)) ? remain_q[StartW-1:0] : StartNone;
  assign synced = mode_q == FRAME_EMIT;
  assign mismatch = item_first && synced && item_start != start_expected;

  // Decide whether the flit's headers are reported, counted or lost
  always_comb begin
    mode = mode_q;
    if (item_first) begin
      if (mismatch) begin
        mode = start_ok ? FRAME_COUNT : FRAME_BLIND;
      end else if (start_ok || synced) begin
        mode = FRAME_EMIT;
      end else begin
        mode = FRAME_BLIND;
      end
    end
  end

  assign flit_error   = item_first ? mismatch : error_q;

  // Enter the beat from the start offset at beat 0, else from the carried position
  assign remain_entry = (item_first && start_ok) ? pos_t'(item_start) : remain_q;

  // Count the payload slots of the beat
  always_comb begin
    unique case (rebuild_frame_stream.idx)
      2'd0: slots_here = pos_t'(FrameSlots - FirstSlot);
      2'd3: slots_here = pos_t'(LastSlots);
      default: slots_here = pos_t'(FrameSlots);
    endcase
  end

  assign entry_here = remain_entry < slots_here;
  assign entry = SlotW'(remain_entry) + ((rebuild_frame_stream.idx == '0) ? SlotW'(FirstSlot) : '0);
  assign entry_half = entry[HalfW-1:0];
  assign rise_half = low_exit[entry_half][HalfW-1:0];
  assign low_rises = low_exit[entry_half] < beat_limit;

  // Select the chain of the entry slot, through the high half when the low half leads into it
  always_comb begin
    found = '0;
    chain_exit = low_exit[entry_half];
    if (entry[SlotW-1]) begin
      found = {high_found[entry_half], HalfSlots'(0)};
      chain_exit = high_exit[entry_half];
    end else if (low_rises) begin
      found = {high_found[rise_half], low_found[entry_half]};
      chain_exit = high_exit[rise_half];
    end else begin
      found = {HalfSlots'(0), low_found[entry_half]};
    end
    if (!entry_here) begin
      found = '0;
    end
  end

  // Register the exit and the slots passed apart, and subtract them in the next cycle, because the
  // subtraction after the chain selection does not fit the arrival cycle
  assign exit_next = entry_here ? chain_exit : remain_entry;
  assign passed_next = entry_here ? beat_limit : slots_here;
  assign remain_q = exit_q - passed_q;

  // Leave out NOPs
  always_comb begin
    for (int slot = 0; slot < FrameSlots; slot++) begin
      nop[slot] = slot_word[slot] == NopDword;
    end
  end

  // Update the position. A marker or a mismatch loses it until the next flit's start offset.
  always_ff @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
      mode_q       <= FRAME_BLIND;
      error_q      <= 1'b0;
      exit_q       <= '0;
      passed_q     <= '0;
      lead_bytes_q <= '0;
    end else if (flush) begin
      mode_q       <= FRAME_BLIND;
      error_q      <= 1'b0;
      exit_q       <= '0;
      passed_q     <= '0;
      lead_bytes_q <= '0;
    end else if (arrive) begin
      // Keep the tail of the beat for the dword that straddles into the next
      lead_bytes_q <= rebuild_frame_stream.data[8*(BeatBytes-LeadBytes)+:8*LeadBytes];
      if (!item_beat) begin
        mode_q  <= FRAME_BLIND;
        error_q <= 1'b0;
      end else begin
        exit_q   <= exit_next;
        passed_q <= passed_next;
        if (item_first) begin
          mode_q  <= mode;
          error_q <= mismatch;
        end
      end
    end
  end

  // Frame the item as it arrives. A marker's zero data is framed too and never shown as a header.
  assign framed = '{
          flit_end: item_last,
          gap: !item_beat || mismatch,
          error: item_last && flit_error,
          emit: item_beat && mode == FRAME_EMIT,
          count: item_beat && mode == FRAME_COUNT,
          seq: rebuild_frame_stream.seq,
          ts: rebuild_frame_stream.ts,
          ot: rebuild_frame_stream.ot[OrderW-1:0],
          found: found & ~nop,
          word: slot_word
      };

  //--------------------------------------------------------------------------------------------
  // Places
  //--------------------------------------------------------------------------------------------

  // Write every item into the next place in turn. The head leaves when the checker takes it, or
  // is evicted when an item reaches a full framer, which only a release that went ahead without
  // the ready can do.
  assign full = held_q == HeldW'(Places);
  assign frame_check_evict = full && arrive;
  assign leave = held_q != '0 && !flush && (check_frame_take || frame_check_evict);
  assign held_d = held_q + HeldW'(arrive) - HeldW'(leave);

  always_ff @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
      held_q  <= '0;
      read_q  <= Places'(1);
      write_q <= Places'(1);
      shown_q <= 1'b0;
    end else if (flush) begin
      held_q  <= '0;
      read_q  <= Places'(1);
      write_q <= Places'(1);
      shown_q <= 1'b0;
    end else begin
      held_q <= held_d;
      if (leave) begin
        read_q <= {read_q[Places-2:0], read_q[Places-1]};
      end
      if (arrive) begin
        write_q <= {write_q[Places-2:0], write_q[Places-1]};
      end
      shown_q <= show && !leave;
    end
  end

  for (genvar place = 0; place < Places; place++) begin : g_place
    framed_t item_q;

    assign place_load[place] = arrive && write_q[place];

    blm_clock_gate u_place_gate (
        .clk    (clk),
        .en     (place_load[place]),
        .test_en(1'b0),
        .gclk   (place_clk[place])
    );

    always_ff @(posedge place_clk[place]) begin
      item_q <= framed;
    end

    assign place_item[place] = item_q;
  end

  // Select the head and the item behind it
  assign behind = (held_q >= HeldW'(2)) ? {read_q[Places-2:0], read_q[Places-1]} : '0;

  always_comb begin
    head = '0;
    behind_ot = '0;
    for (int place = 0; place < Places; place++) begin
      head = head | ({$bits(framed_t) {read_q[place]}} & place_item[place]);
      behind_ot = behind_ot | ({OrderW{behind[place]}} & place_item[place].ot);
    end
  end

  // Bound the items behind the head by the oldest of them, or by the rebuilder's bound
  assign frame_check_bound = (held_q >= HeldW'(2)) ? behind_ot : rebuild_frame_bound[OrderW-1:0];

  // Show nothing in a flush cycle, so what leaves matches what is counted
  assign show = held_q != '0 && !flush;
  assign show_new = show && !shown_q;

  assign frame_check_beat = '{
          valid: show,
          flit_end: head.flit_end && show,
          gap: head.gap && show,
          seq: head.seq,
          ts: head.ts,
          ot: head.ot,
          hdr_valid: (head.emit && show) ? head.found : '0,
          hdr: head.word
      };

  // Raise the ready when the items held after this cycle, one that may be on its way and one
  // more all fit in the framer
  always_ff @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (flush ? '0 : held_d) + HeldW'(ready_q && !flush) < HeldW'(Places);
    end
  end

  assign frame_rebuild_ready = ready_q;

  // Report a framing error with its flit's arrival time
  always_comb begin
    frame_event = '0;
    if (show_new && head.error) begin
      frame_event.valid = 1'b1;
      frame_event.code = EV_FRAMING_ERROR;
      frame_event.dir = Dir;
      frame_event.seq = head.seq;
      frame_event.count = 8'd1;
      frame_event.ts = head.ts;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Statistics
  //--------------------------------------------------------------------------------------------

  // Count what was first shown a cycle earlier
  always_comb begin
    found_count = '0;
    for (int slot = 0; slot < FrameSlots; slot++) begin
      found_count += CountW'(head.found[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
      stat_q <= '0;
    end else if (flush) begin
      stat_q <= '0;
    end else begin
      stat_q.headers <= (show_new && head.emit) ? found_count : '0;
      stat_q.skipped <= (show_new && head.count) ? found_count : '0;
      stat_q.framing_error <= show_new && head.error;
    end
  end

  assign frame_regs_stat = stat_q;

  // Framing needs neither the stream's gap length, reason and status nor the high bits of the
  // order times
  logic unused_inputs;
  assign unused_inputs = ^{
          rebuild_frame_stream.count,
          rebuild_frame_stream.reason,
          rebuild_frame_stream.status,
          rebuild_frame_stream.ot[TsW-1:OrderW],
          rebuild_frame_bound[TsW-1:OrderW]
      };

endmodule
