// Protocol checker header queue of one direction

module blm_check_queue
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  frame_beat_t                 frame_check_beat,
    input  ts_t                         rebuild_check_mark,
    input  logic                        batch_take,
    input  logic                        flit_free,
    output batch_t                      batch,
    output flit_time_t  [FlitSlots-1:0] flit_time,
    output seq_t        [FlitSlots-1:0] flit_seq,
    output count_t      [FlitSlots-1:0] flit_overrun,
    output flit_end_t                   flit_end,
    output stamp_t                      watermark,
    output logic                        pause,
    output logic        [          4:0] unchecked
);

  localparam int unsigned Depth = 8;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned MarkDelay = 4;
  localparam int unsigned FlitCountW = $clog2(FlitSlots + 1);

  // Room kept for a flit whose release has started when the pause is raised
  localparam int unsigned PauseRoom = 4;

  typedef logic [PtrW-1:0] ptr_t;

  typedef struct packed {
    logic                  gap;
    logic                  last;
    flit_slot_t            slot;
    logic [FrameSlots-1:0] mask;
  } entry_ctrl_t;

  // Flit table
  logic        [ FlitSlots-1:0]                       flit_valid_q;
  flit_time_t  [ FlitSlots-1:0]                       flit_time_q;
  seq_t        [ FlitSlots-1:0]                       flit_seq_q;
  count_t      [ FlitSlots-1:0]                       flit_overrun_q;
  flit_slot_t                                         alloc_ptr_q;
  flit_slot_t                                         free_ptr_q;
  logic        [FlitCountW-1:0]                       flit_count_q;
  logic                                               open_q;
  logic                                               untracked_q;

  // Entry queue
  entry_ctrl_t [     Depth-1:0]                       entry_ctrl_q;
  logic        [     Depth-1:0][FrameSlots-1:0][31:0] entry_hdr_q;
  logic        [     Depth-1:0]                       entry_clk;
  logic        [     Depth-1:0]                       entry_write;
  ptr_t                                               write_ptr_q;
  ptr_t                                               read_ptr_q;
  logic        [        PtrW:0]                       count_q;
  logic        [FrameSlots-1:0]                       taken_q;

  // Marker kept back while the queue is full
  logic                                               pend_valid_q;
  logic                                               lost_q;
  logic                                               pend_gap_q;
  logic                                               pend_last_q;
  flit_slot_t                                         pend_slot_q;

  stamp_t      [ MarkDelay-1:0]                       mark_q;

  // Input beat
  logic                                               has_headers;
  logic                                               pure_marker;
  logic                                               flit_beat;
  logic                                               alloc;
  logic                                               tracked;
  flit_slot_t                                         beat_slot;
  logic                                               beat_entry;
  logic                                               beat_last;
  logic                                               write_beat;
  logic                                               write_pend;
  logic                                               drop_headers;
  logic                                               make_pend;
  logic        [           4:0]                       header_count;
  count_t                                             overrun_base;
  count_t                                             orphan_q;
  logic                                               space;

  // Head of the queue
  entry_ctrl_t                                        head;
  logic        [FrameSlots-1:0]                       head_left;
  logic        [     Lanes-1:0][FrameSlots-1:0]       lane_pick;
  logic        [FrameSlots-1:0]                       shown;
  logic                                               head_over;
  logic                                               head_final;
  logic                                               pop;

  function automatic ptr_t next_ptr(input ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Classify the input beat
  assign has_headers = |frame_check_beat.hdr_valid;
  assign pure_marker = frame_check_beat.gap && !has_headers && !frame_check_beat.flit_end;
  assign flit_beat = frame_check_beat.valid && !pure_marker;
  assign alloc = flit_beat && !open_q && !untracked_q && (flit_count_q < FlitCountW'(FlitSlots));
  assign tracked = flit_beat && (open_q || alloc);
  assign beat_slot = open_q ? alloc_ptr_q - 1'b1 : alloc_ptr_q;
  assign beat_last = tracked && frame_check_beat.flit_end;
  assign beat_entry = frame_check_beat.valid &&
      ((tracked && has_headers) || beat_last || frame_check_beat.gap);

  always_comb begin
    header_count = '0;
    for (int slot = 0; slot < FrameSlots; slot++) begin
      header_count += 5'(frame_check_beat.hdr_valid[slot]);
    end
  end

  // Headers lost while the flit table was full are reported with the next flit it takes
  assign overrun_base = alloc ? orphan_q : flit_overrun_q[beat_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphan_q <= '0;
    end else if (flush) begin
      orphan_q <= '0;
    end else if (alloc) begin
      orphan_q <= '0;
    end else if (drop_headers && !tracked) begin
      orphan_q <= (orphan_q > ~count_t'(header_count)) ? '1 : orphan_q + count_t'(header_count);
    end
  end

  // Choose what enters the queue this cycle. A kept-back marker goes first, and a beat that finds
  // no room loses its headers but keeps its flags in the marker.
  assign space = count_q < (PtrW + 1)'(Depth);
  assign write_pend = pend_valid_q && space;
  assign write_beat = beat_entry && space && !pend_valid_q;
  assign make_pend = beat_entry && !write_beat && (frame_check_beat.gap || beat_last);
  assign drop_headers = frame_check_beat.valid && has_headers && !write_beat;
  assign unchecked = drop_headers ? header_count : '0;

  // Headers lost to an overrun act as a gap before the next entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else if (flush) begin
      lost_q <= 1'b0;
    end else if (drop_headers) begin
      lost_q <= 1'b1;
    end else if (write_pend || write_beat) begin
      lost_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_gap_q   <= 1'b0;
      pend_last_q  <= 1'b0;
      pend_slot_q  <= '0;
    end else if (flush) begin
      pend_valid_q <= 1'b0;
    end else if (make_pend) begin
      pend_valid_q <= 1'b1;
      pend_gap_q   <= frame_check_beat.gap || (pend_valid_q && !write_pend && pend_gap_q);
      pend_last_q  <= beat_last || (pend_valid_q && !write_pend && pend_last_q);
      if (beat_last) begin
        pend_slot_q <= beat_slot;
      end
    end else if (write_pend) begin
      pend_valid_q <= 1'b0;
    end
  end

  // Keep the flit table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid_q <= '0;
      flit_time_q <= '0;
      flit_seq_q <= '0;
      flit_overrun_q <= '0;
      alloc_ptr_q <= '0;
      free_ptr_q <= '0;
      flit_count_q <= '0;
      open_q <= 1'b0;
      untracked_q <= 1'b0;
    end else if (flush) begin
      flit_valid_q <= '0;
      alloc_ptr_q <= '0;
      free_ptr_q <= '0;
      flit_count_q <= '0;
      open_q <= 1'b0;
      untracked_q <= 1'b0;
    end else begin
      if (alloc) begin
        flit_valid_q[alloc_ptr_q] <= 1'b1;
        flit_time_q[alloc_ptr_q] <= '{known: 1'b0, stamp: mark_q[MarkDelay-1]};
        flit_seq_q[alloc_ptr_q] <= frame_check_beat.seq;
        flit_overrun_q[alloc_ptr_q] <= orphan_q;
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (tracked && drop_headers) begin
        flit_overrun_q[beat_slot] <= (overrun_base > ~count_t'(header_count)) ?
            '1 : overrun_base + count_t'(header_count);
      end
      if (beat_last) begin
        flit_time_q[beat_slot] <= '{known: 1'b1, stamp: frame_check_beat.ts[StampW-1:0]};
      end
      if (flit_free) begin
        flit_valid_q[free_ptr_q] <= 1'b0;
        free_ptr_q <= free_ptr_q + 1'b1;
      end
      flit_count_q <= flit_count_q + FlitCountW'(alloc) - FlitCountW'(flit_free);

      // A flit the table cannot take is only counted, up to its last beat
      if (frame_check_beat.valid && frame_check_beat.flit_end) begin
        open_q <= 1'b0;
        untracked_q <= 1'b0;
      end else if (alloc) begin
        open_q <= 1'b1;
      end else if (flit_beat && !open_q) begin
        untracked_q <= 1'b1;
      end
    end
  end

  assign flit_time = flit_time_q;
  assign flit_seq = flit_seq_q;
  assign flit_overrun = flit_overrun_q;
  assign flit_end = '{valid: beat_last, slot: beat_slot, stamp: frame_check_beat.ts[StampW-1:0]};

  // Write the entry queue
  for (genvar index = 0; index < Depth; index++) begin : g_entry
    assign entry_write[index] = write_beat && (write_ptr_q == ptr_t'(index));

    blm_clock_gate u_gate (
        .clk    (clk),
        .en     (entry_write[index]),
        .test_en(1'b0),
        .gclk   (entry_clk[index])
    );

    logic [FrameSlots-1:0][31:0] hdr_q;

    always_ff @(posedge entry_clk[index]) begin
      hdr_q <= frame_check_beat.hdr;
    end

    assign entry_hdr_q[index] = hdr_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_ctrl_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      taken_q <= '0;
    end else if (flush) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      taken_q <= '0;
    end else begin
      if (write_pend) begin
        entry_ctrl_q[write_ptr_q] <= '{
            gap: pend_gap_q || lost_q,
            last: pend_last_q,
            slot: pend_slot_q,
            mask: '0
        };
      end else if (write_beat) begin
        entry_ctrl_q[write_ptr_q] <= '{
            gap: frame_check_beat.gap || lost_q,
            last: beat_last,
            slot: beat_slot,
            mask: tracked ? frame_check_beat.hdr_valid : '0
        };
      end
      if (write_pend || write_beat) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      // Pop arrives late, so it only picks between counts prepared from the flops
      if (write_pend || write_beat) begin
        count_q <= pop ? count_q : count_q + 1'b1;
      end else begin
        count_q <= pop ? count_q - 1'b1 : count_q;
      end
      if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
        taken_q <= '0;
      end else if (batch_take) begin
        taken_q <= taken_q | shown;
      end
    end
  end

  // Present the next four headers of the head in slot order
  assign head = entry_ctrl_q[read_ptr_q];
  assign head_left = head.mask & ~taken_q;

  // Count the headers up to each slot in four prefix levels, saturating at seven
  always_comb begin
    logic [FrameSlots-1:0][2:0] upto;
    for (int slot = 0; slot < FrameSlots; slot++) begin
      upto[slot] = 3'(head_left[slot]);
    end
    for (int span = 1; span < FrameSlots; span = span * 2) begin
      for (int slot = FrameSlots - 1; slot >= span; slot--) begin
        logic [3:0] sum;
        sum = 4'(upto[slot]) + 4'(upto[slot-span]);
        upto[slot] = sum[3] ? 3'd7 : sum[2:0];
      end
    end
    shown = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int slot = 0; slot < FrameSlots; slot++) begin
        lane_pick[lane][slot] = head_left[slot] && upto[slot] == 3'(lane + 1);
      end
      shown = shown | lane_pick[lane];
    end
    head_over = upto[FrameSlots-1] > 3'(Lanes);
  end

  assign head_final = !head_over;
  assign pop = batch_take && head_final;

  always_comb begin
    logic [FrameSlots-1:0][31:0] head_hdr;
    head_hdr = entry_hdr_q[read_ptr_q];
    batch = '0;
    batch.valid = count_q != '0;
    batch.gap = head.gap && (taken_q == '0);
    batch.last = head.last && head_final;
    batch.slot = head.slot;
    for (int lane = 0; lane < Lanes; lane++) begin
      batch.hdr_valid[lane] = |lane_pick[lane];
      for (int slot = 0; slot < FrameSlots; slot++) begin
        batch.hdr[lane] = batch.hdr[lane] | (head_hdr[slot] & {32{lane_pick[lane][slot]}});
      end
    end
  end

  // Delay the rebuilder's mark by four cycles. The mark may pass a flit as soon as its release
  // starts, and the flit's first beat reaches this queue three cycles later, so the delayed mark
  // still covers it when it enters the flit table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else begin
      mark_q <= {mark_q[MarkDelay-2:0], rebuild_check_mark[StampW-1:0]};
    end
  end

  // Publish the oldest arrival time not yet checked. Flits still on their way from the rebuilder
  // left it at least three cycles ago, and a flit that may be entering the table now counts with
  // its bound. The minimum is taken as a tree to keep the path to the other direction short.
  always_comb begin
    stamp_t entry_bound;
    stamp_t idle_mark;
    stamp_t entry_mark;
    logic [FlitSlots-1:0] oldest_valid;
    stamp_t [FlitSlots-1:0] oldest;

    // Take the oldest flit in the table
    oldest_valid = flit_valid_q;
    for (int slot = 0; slot < FlitSlots; slot++) begin
      oldest[slot] = flit_time_q[slot].stamp;
    end
    for (int span = 1; span < FlitSlots; span = span * 2) begin
      for (int slot = 0; slot + span < FlitSlots; slot += 2 * span) begin
        if (!oldest_valid[slot] || (oldest_valid[slot+span] && stamp_le(
                oldest[slot+span], oldest[slot]
            ))) begin
          oldest_valid[slot] = oldest_valid[slot+span];
          oldest[slot] = oldest[slot+span];
        end
      end
    end

    // Prepare the result with and without an entering flit, because the input beat comes late
    entry_bound = stamp_le(mark_q[MarkDelay-1], mark_q[MarkDelay-2]) ? mark_q[MarkDelay-1] :
        mark_q[MarkDelay-2];
    idle_mark = mark_q[MarkDelay-2];
    entry_mark = entry_bound;
    if (oldest_valid[0] && stamp_le(oldest[0], mark_q[MarkDelay-2])) begin
      idle_mark = oldest[0];
    end
    if (oldest_valid[0] && stamp_le(oldest[0], entry_bound)) begin
      entry_mark = oldest[0];
    end
    watermark = (frame_check_beat.valid && !open_q) ? entry_mark : idle_mark;
  end

  // Pause only near full. The rebuilder keeps its mark at the start of a hold until the hold
  // drains, so frequent short pauses would stop the other direction's decisions.
  assign pause = (count_q >= (PtrW + 1)'(Depth - PauseRoom)) ||
      (flit_count_q >= FlitCountW'(FlitSlots - 1));

  logic unused_mark;
  assign unused_mark = ^rebuild_check_mark[TsW-1:StampW];

endmodule
