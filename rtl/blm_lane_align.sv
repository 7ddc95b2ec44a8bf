// Lane aligner and gearbox

(* keep_hierarchy *)
module blm_lane_align
  import blm_pkg::*;
#(
    parameter dir_t Dir = 1'b0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           flush,
    // The reseed time belongs to the tracker, so only enable and the limit are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_link_t      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ts_t            now_before,
    input  pcs_beat_t      pcs_align_beat,
    input  mode_t          pcs_align_mode,
    input  align_verdict_t crc_align_verdict,
    output logic           align_fec_ready,
    output beat_data_t     align_fec_data,
    output ts_t            align_fec_ts,
    input  logic           fec_align_pop,
    output align_status_t  align_regs_status,
    output align_stat_t    align_regs_stat,
    output event_t         align_event
);

  // Geometry in 8-byte chunks, one lane word each
  localparam int unsigned ChunkW = LaneW;
  localparam int unsigned RowChunks = BeatBytes / LaneBytes;
  localparam int unsigned FlitChunks = FlitBytes / LaneBytes;
  localparam int unsigned ChunkIndexW = $clog2(RowChunks);
  localparam int unsigned PositionW = $clog2(FlitChunks);
  localparam int unsigned RowIndexW = PositionW - ChunkIndexW;

  // Gearbox FIFO of two flit slots
  localparam int unsigned FifoSlots = 2;
  localparam int unsigned FifoRows = FifoSlots * BeatsPerFlit;
  localparam int unsigned FifoRowW = $clog2(FifoRows);
  localparam logic [RowIndexW-1:0] LastRow = RowIndexW'(BeatsPerFlit - 1);

  // Counter widths
  // At most about nine flits wait for a verdict (two in the FIFO, the rest in the decoder and checker).
  localparam int unsigned InFlightW = 5;
  localparam int unsigned RunW = $bits(cfg.uncorrectable_limit);
  localparam int unsigned EventCountW = 8;

  typedef logic [ChunkW-1:0] chunk_t;

  // Lane mappings, one-hot
  typedef struct packed {
    logic x4_reversed;
    logic x4;
    logic x2_reversed;
    logic x2;
    logic x1;
  } route_t;

  // Input stage
  logic                                        valid_s0;
  logic                                        os_s0;
  logic                                        sod_s0;
  logic           [   NumLanes-1:0][LaneW-1:0] lanes_s0;
  mode_t                                       mode_s0;
  align_verdict_t                              verdict_s0;
  logic                                        enable_s0;
  ts_t                                         now_s0;

  // Alignment state
  logic                                        aligned;
  logic                                        confirmed;
  logic                                        good_seen;
  logic                                        os_seen;
  mode_t                                       mode_held;
  logic           [  PositionW-1:0]            flit_position;
  logic           [       RunW-1:0]            uncorrectable_run;
  logic           [  InFlightW-1:0]            in_flight;
  logic           [  InFlightW-1:0]            stale;

  // Beat decode
  logic                                        data_beat_s0;
  logic                                        os_beat_s0;
  logic           [  PositionW-1:0]            beat_chunks_s0;
  logic           [ChunkIndexW-1:0]            chunk_mask_s0;

  // Alignment decisions
  logic                                        inside_flit;
  logic                                        beat_break;
  logic                                        verdict_counts;
  logic           [       RunW-1:0]            run_next;
  logic                                        run_limit_hit;
  logic                                        verdict_break;
  logic                                        lose;
  logic                                        stay_aligned;
  logic                                        acquire;
  logic                                        accept;
  logic           [  PositionW-1:0]            position_base;
  logic           [  InFlightW-1:0]            in_flight_next;

  // Assembly register
  route_t                                      route_s0;
  chunk_t         [  RowChunks-1:0]            chunk_in_s0;
  logic           [  RowChunks-1:0]            chunk_write_s0;
  logic                                        row_done_s0;
  logic                                        flit_done_s0;
  logic           [      BeatW-1:0]            assembly_row_s1;
  logic                                        row_done_s1;
  logic           [  RowIndexW-1:0]            row_index_s1;

  // Gearbox FIFO
  logic           [  FifoSlots-1:0]            slot_full;
  logic                                        rd_slot;
  logic           [  RowIndexW-1:0]            rd_beat;
  logic                                        wr_slot;
  logic                                        drop;
  logic                                        row_free;
  logic                                        row_write;
  logic                                        last_row;
  logic                                        commit;
  logic                                        overflow;
  logic                                        pop;
  logic                                        pop_last;
  logic           [   FifoRows-1:0]            read_select;
  logic           [   FifoRows-1:0]            fifo_row_write;
  beat_data_t                                  fifo_data         [ FifoRows];
  ts_t                                         slot_ts           [FifoSlots];

  // Events waiting behind a higher-priority one
  logic           [EventCountW-1:0]            acquired_pending;
  logic           [EventCountW-1:0]            overflow_pending;
  logic           [EventCountW-1:0]            acquired_total;
  logic           [EventCountW-1:0]            overflow_total;
  logic                                        event_valid;
  event_code_e                                 event_code;
  logic           [EventCountW-1:0]            event_count;
  logic                                        acquired_late;
  logic                                        event_valid_q;
  event_code_e                                 event_code_q;
  logic           [EventCountW-1:0]            event_count_q;
  ts_t                                         event_ts_n;

  // Register the PCS beat, mode and verdict of one cycle together
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0   <= 1'b0;
      os_s0      <= 1'b0;
      sod_s0     <= 1'b0;
      mode_s0    <= '0;
      verdict_s0 <= '0;
      enable_s0  <= 1'b0;
    end else if (flush) begin
      valid_s0   <= 1'b0;
      os_s0      <= 1'b0;
      sod_s0     <= 1'b0;
      mode_s0    <= '0;
      verdict_s0 <= '0;
      enable_s0  <= 1'b0;
    end else begin
      valid_s0   <= pcs_align_beat.valid;
      os_s0      <= pcs_align_beat.os;
      sod_s0     <= pcs_align_beat.sod;
      mode_s0    <= pcs_align_mode;
      verdict_s0 <= crc_align_verdict;
      enable_s0  <= cfg.enable;
    end
  end

  always_ff @(posedge clk) begin
    lanes_s0 <= pcs_align_beat.data;
  end

  // Stamp the registered beat with the cycle in which it was at the port
  assign now_s0 = now_before;

  // Classify the beat
  assign data_beat_s0 = valid_s0 & ~os_s0;
  assign os_beat_s0 = valid_s0 & os_s0;

  // Size the beat in chunks
  always_comb begin
    case (mode_s0.width)
      WIDTH_X4: begin
        beat_chunks_s0 = PositionW'(4);
        chunk_mask_s0  = ChunkIndexW'(3);
      end
      WIDTH_X2: begin
        beat_chunks_s0 = PositionW'(2);
        chunk_mask_s0  = ChunkIndexW'(1);
      end
      default: begin
        beat_chunks_s0 = PositionW'(1);
        chunk_mask_s0  = ChunkIndexW'(0);
      end
    endcase
  end

  // Find breaks in the current flit
  assign inside_flit = aligned & (flit_position != '0);
  assign beat_break = inside_flit & (os_beat_s0 | (data_beat_s0 & sod_s0));

  // Judge the verdicts of this acquisition
  assign verdict_counts = verdict_s0.valid & (stale == '0) & aligned;
  assign run_next = (uncorrectable_run == '1) ? uncorrectable_run : uncorrectable_run + 1'b1;
  assign run_limit_hit = (cfg.uncorrectable_limit != '0) & (run_next >= cfg.uncorrectable_limit);
  assign verdict_break = verdict_counts &
      (confirmed ? (verdict_s0.uncorrectable & run_limit_hit) : ~verdict_s0.good);

  // Decide loss and acquisition
  assign lose = aligned & enable_s0 & ((mode_s0 != mode_held) | beat_break | verdict_break);
  assign stay_aligned = aligned & enable_s0 & ~lose;
  assign acquire = enable_s0 & ~stay_aligned & data_beat_s0 & (sod_s0 | os_seen) &
      (mode_s0.width != WIDTH_RSVD);
  assign accept = data_beat_s0 & (stay_aligned | acquire);
  assign position_base = acquire ? '0 : flit_position;

  // Count flits whose verdicts are still due
  always_comb begin
    in_flight_next = in_flight;
    if (commit && !verdict_s0.valid) begin
      in_flight_next = in_flight + 1'b1;
    end else if (!commit && verdict_s0.valid && in_flight != '0) begin
      in_flight_next = in_flight - 1'b1;
    end
  end

  // Update the alignment state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned           <= 1'b0;
      confirmed         <= 1'b0;
      good_seen         <= 1'b0;
      os_seen           <= 1'b0;
      mode_held         <= '0;
      flit_position     <= '0;
      uncorrectable_run <= '0;
      in_flight         <= '0;
      stale             <= '0;
    end else if (flush) begin
      aligned           <= 1'b0;
      confirmed         <= 1'b0;
      good_seen         <= 1'b0;
      os_seen           <= 1'b0;
      flit_position     <= '0;
      uncorrectable_run <= '0;
      in_flight         <= '0;
      stale             <= '0;
    end else begin
      aligned   <= stay_aligned | acquire;
      in_flight <= in_flight_next;

      if (os_beat_s0) begin
        os_seen <= 1'b1;
      end else if (data_beat_s0) begin
        os_seen <= 1'b0;
      end

      if (acquire) begin
        mode_held <= mode_s0;
      end

      if (accept) begin
        flit_position <= position_base + beat_chunks_s0;
      end else if (!stay_aligned) begin
        flit_position <= '0;
      end

      if (acquire || !stay_aligned) begin
        confirmed         <= 1'b0;
        good_seen         <= 1'b0;
        uncorrectable_run <= '0;
      end else if (verdict_counts && confirmed) begin
        uncorrectable_run <= verdict_s0.uncorrectable ? run_next : '0;
      end else if (verdict_counts) begin
        confirmed <= good_seen;
        good_seen <= 1'b1;
      end

      if (acquire) begin
        stale <= in_flight_next;
      end else if (verdict_s0.valid && stale != '0) begin
        stale <= stale - 1'b1;
      end
    end
  end

  // Pick the lane mapping
  // The reserved width takes the x4 mapping, because it never writes the row.
  assign route_s0 = '{
          x4_reversed: mode_s0.width[1] & mode_s0.reverse,
          x4: mode_s0.width[1] & ~mode_s0.reverse,
          x2_reversed: (mode_s0.width == WIDTH_X2) & mode_s0.reverse,
          x2: (mode_s0.width == WIDTH_X2) & ~mode_s0.reverse,
          x1: mode_s0.width == WIDTH_X1
      };

  // Place the beat's chunks at the fill position of the row
  // Each row chunk takes its bytes from the lanes in stream order, so a beat of w lanes repeats
  // every w chunks, and reversal puts logical lane i on physical lane w-1-i.
  for (genvar chunk = 0; chunk < RowChunks; chunk++) begin : g_chunk_in
    localparam int unsigned First2 = LaneBytes * (chunk % 2);
    localparam int unsigned First4 = LaneBytes * (chunk % 4);

    always_comb begin
      for (int unsigned b = 0; b < LaneBytes; b++) begin
        chunk_in_s0[chunk][8*b+:8] =
            ({8{route_s0.x1}} & lanes_s0[0][8*b+:8]) |
            ({8{route_s0.x2}} & lanes_s0[(First2+b)%2][8*((First2+b)/2)+:8]) |
            ({8{route_s0.x2_reversed}} & lanes_s0[1-(First2+b)%2][8*((First2+b)/2)+:8]) |
            ({8{route_s0.x4}} & lanes_s0[(First4+b)%4][8*((First4+b)/4)+:8]) |
            ({8{route_s0.x4_reversed}} & lanes_s0[3-(First4+b)%4][8*((First4+b)/4)+:8]);
      end
    end

    assign chunk_write_s0[chunk] = accept &
        (((ChunkIndexW'(chunk) ^ position_base[ChunkIndexW-1:0]) & ~chunk_mask_s0) == '0);
  end

  assign row_done_s0  = accept & ((position_base[ChunkIndexW-1:0] | chunk_mask_s0) == '1);
  assign flit_done_s0 = row_done_s0 & (position_base[PositionW-1:ChunkIndexW] == LastRow);

  // Assemble the row, one clock gate per chunk
  // The register holds the complement of the row, so the lane selection loads it from the input
  // flops' inverted outputs and the FIFO rows load its own inverted output, with no inverter
  // per bit on either side.
  for (genvar chunk = 0; chunk < RowChunks; chunk++) begin : g_assembly
    logic   chunk_clk;
    chunk_t chunk_data;

    blm_clock_gate u_gate (
        .clk    (clk),
        .en     (chunk_write_s0[chunk]),
        .test_en(1'b0),
        .gclk   (chunk_clk)
    );

    always_ff @(posedge chunk_clk) begin
      chunk_data <= ~chunk_in_s0[chunk];
    end

    assign assembly_row_s1[chunk*ChunkW+:ChunkW] = ~chunk_data;
  end

  // Pass the row completion on to the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_done_s1  <= 1'b0;
      row_index_s1 <= '0;
    end else if (flush) begin
      row_done_s1  <= 1'b0;
      row_index_s1 <= '0;
    end else begin
      row_done_s1 <= row_done_s0;
      if (row_done_s0) begin
        row_index_s1 <= position_base[PositionW-1:ChunkIndexW];
      end
    end
  end

  // Check room for the completed row
  // A full write slot can only be the head slot, and rows it has already sent are free.
  assign row_free = ~slot_full[wr_slot] | (rd_beat > row_index_s1);
  assign row_write = row_done_s1 & row_free;
  assign last_row = row_done_s1 & (row_index_s1 == LastRow);
  assign commit = last_row & row_free & ~drop;
  assign overflow = last_row & ~commit;

  // Consume the head row
  assign pop = fec_align_pop & slot_full[rd_slot];
  assign pop_last = pop & (rd_beat == LastRow);

  // Update the FIFO pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full   <= '0;
      rd_slot     <= 1'b0;
      rd_beat     <= '0;
      read_select <= FifoRows'(1);
      wr_slot     <= 1'b0;
      drop        <= 1'b0;
    end else if (flush) begin
      slot_full   <= '0;
      rd_slot     <= 1'b0;
      rd_beat     <= '0;
      read_select <= FifoRows'(1);
      wr_slot     <= 1'b0;
      drop        <= 1'b0;
    end else begin
      for (int slot = 0; slot < FifoSlots; slot++) begin
        if (commit && wr_slot == 1'(slot)) begin
          slot_full[slot] <= 1'b1;
        end else if (pop_last && rd_slot == 1'(slot)) begin
          slot_full[slot] <= 1'b0;
        end
      end

      if (pop) begin
        rd_beat     <= rd_beat + 1'b1;
        read_select <= {read_select[FifoRows-2:0], read_select[FifoRows-1]};
      end
      if (pop_last) begin
        rd_slot <= ~rd_slot;
      end
      if (commit) begin
        wr_slot <= ~wr_slot;
      end

      // Start each flit clean and remember a row that found no room
      if (row_done_s1) begin
        drop <= ((row_index_s1 != '0) & drop) | ~row_free;
      end
    end
  end

  // Write FIFO rows, one clock gate per row
  for (genvar row = 0; row < FifoRows; row++) begin : g_fifo
    logic       row_clk;
    beat_data_t row_data;

    assign fifo_row_write[row] = row_write & ({wr_slot, row_index_s1} == FifoRowW'(row));

    blm_clock_gate u_gate (
        .clk    (clk),
        .en     (fifo_row_write[row]),
        .test_en(1'b0),
        .gclk   (row_clk)
    );

    always_ff @(posedge row_clk) begin
      row_data <= assembly_row_s1;
    end

    assign fifo_data[row] = row_data;
  end

  // Keep one timestamp per slot, written with the flit's last row a cycle before its commit.
  // The slot is then empty or leaves in that cycle, and a flit that does not commit leaves its
  // time in an empty slot, where nothing reads it. The time is kept inverted, like the event's,
  // so both load one inverted copy of the input and the slot select drives the port directly.
  for (genvar slot = 0; slot < FifoSlots; slot++) begin : g_slot_ts
    logic ts_write;
    logic ts_clk;
    ts_t  ts_data;

    assign ts_write = flit_done_s0 & (wr_slot == 1'(slot)) &
        (~slot_full[slot] | (pop_last & (rd_slot == 1'(slot))));

    blm_clock_gate u_gate (
        .clk    (clk),
        .en     (ts_write),
        .test_en(1'b0),
        .gclk   (ts_clk)
    );

    always_ff @(posedge ts_clk) begin
      ts_data <= ~now_s0;
    end

    assign slot_ts[slot] = ~ts_data;
  end

  // Present the oldest whole flit
  // A lone full slot is always the head, so the ready needs no head pointer.
  assign align_fec_ready = ((|slot_full) & (rd_beat == '0)) | (&slot_full);
  always_comb begin
    align_fec_data = '0;
    for (int row = 0; row < FifoRows; row++) begin
      align_fec_data |= fifo_data[row] & {BeatW{read_select[row]}};
    end
  end
  assign align_fec_ts = slot_ts[rd_slot];

  // Merge this cycle's events with those still waiting
  assign acquired_total = (acquire && acquired_pending != '1) ?
      acquired_pending + 1'b1 : acquired_pending;
  assign overflow_total = (overflow && overflow_pending != '1) ?
      overflow_pending + 1'b1 : overflow_pending;

  // Send a loss first, then an acquisition, then an overflow
  always_comb begin
    event_valid = 1'b0;
    event_code  = EV_NONE;
    event_count = EventCountW'(1);
    if (lose) begin
      event_valid = 1'b1;
      event_code  = EV_ALIGN_LOST;
    end else if (acquired_total != '0) begin
      event_valid = 1'b1;
      event_code  = EV_ALIGN_ACQUIRED;
      event_count = acquired_total;
    end else if (overflow_total != '0) begin
      event_valid = 1'b1;
      event_code  = EV_GEARBOX_OVERFLOW;
      event_count = overflow_total;
    end
  end

  // Register events and statistics
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquired_pending <= '0;
      overflow_pending <= '0;
      event_valid_q    <= 1'b0;
      event_code_q     <= EV_NONE;
      event_count_q    <= '0;
      align_regs_stat  <= '0;
    end else if (flush) begin
      acquired_pending <= '0;
      overflow_pending <= '0;
      event_valid_q    <= 1'b0;
      event_code_q     <= EV_NONE;
      event_count_q    <= '0;
      align_regs_stat  <= '0;
    end else begin
      event_valid_q            <= event_valid;
      event_code_q             <= event_code;
      event_count_q            <= event_count;
      acquired_pending         <= (event_code == EV_ALIGN_ACQUIRED) ? '0 : acquired_total;
      overflow_pending         <= (event_code == EV_GEARBOX_OVERFLOW) ? '0 : overflow_total;

      align_regs_stat.flit     <= commit;
      align_regs_stat.os_beat  <= os_beat_s0 & enable_s0;
      align_regs_stat.acquired <= acquire;
      align_regs_stat.lost     <= lose;
      align_regs_stat.overflow <= overflow;
    end
  end

  // Hold the ts for an acquisition that waited behind a loss, so that it carries the ts of the
  // loss issued in the cycle before. The ts is kept inverted for the same reason as the FIFO rows.
  logic event_ts_clk;

  assign acquired_late = ~lose & (acquired_pending != '0);

  blm_clock_gate u_event_ts_gate (
      .clk    (clk),
      .en     (~acquired_late),
      .test_en(1'b0),
      .gclk   (event_ts_clk)
  );

  always_ff @(posedge event_ts_clk) begin
    event_ts_n <= ~now_s0;
  end

  assign align_event = '{
          valid: event_valid_q,
          code: event_code_q,
          dir: Dir,
          seq: '0,
          count: event_count_q,
          ts: ~event_ts_n
      };

  assign align_regs_status = '{aligned: aligned, confirmed: confirmed, mode: mode_held};

endmodule
