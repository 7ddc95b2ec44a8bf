// Statistics counter bank

module blm_stat_counters
  import blm_pkg::*;
#(
    parameter int unsigned LostW = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  ts_t                        now,
    input  align_stat_t   [NumDir-1:0] align_regs_stat,
    input  crc_stat_t     [NumDir-1:0] crc_regs_stat,
    input  track_stat_t   [NumDir-1:0] track_regs_stat,
    input  rebuild_stat_t [NumDir-1:0] rebuild_regs_stat,
    input  match_stat_t   [NumDir-1:0] match_regs_stat,
    input  frame_stat_t   [NumDir-1:0] frame_regs_stat,
    input  check_stat_t   [NumDir-1:0] check_regs_stat,
    input  logic          [ LostW-1:0] regs_stat_lost,
    input  logic                       regs_stat_snapshot,
    input  logic                       regs_stat_clear,
    input  logic                       regs_stat_sample,
    input  logic          [       9:0] regs_stat_word,
    output logic          [      31:0] stat_regs_rdata,
    output logic                       stat_regs_hit
);

  // Counter widths, each the smallest that cannot saturate within half a second at the worst rate
  // of its ring: one a cycle, one a flit (eight cycles) or several a cycle
  localparam int unsigned WideW = 48;
  localparam int unsigned CycleW = 28;
  localparam int unsigned FlitW = 25;
  localparam int unsigned MultiW = 32;
  localparam int unsigned WordW = 32;
  localparam int unsigned StepW = 6;

  // Counters of one direction
  localparam int unsigned DirCounters = 40;
  localparam int unsigned CntAlignFlit = 0;
  localparam int unsigned CntAlignOsBeat = 1;
  localparam int unsigned CntAlignAcquired = 2;
  localparam int unsigned CntAlignLost = 3;
  localparam int unsigned CntAlignOverflow = 4;
  localparam int unsigned CntCrcClean = 5;
  localparam int unsigned CntCrcCorrected = 6;
  localparam int unsigned CntCrcUncorrectable = 7;
  localparam int unsigned CntCrcMiscorrected = 8;
  localparam int unsigned CntCrcError = 9;
  localparam int unsigned CntCrcSymbols = 10;
  localparam int unsigned CntTrackNew = 11;
  localparam int unsigned CntTrackIdle = 12;
  localparam int unsigned CntTrackRepeat = 13;
  localparam int unsigned CntTrackReserved = 14;
  localparam int unsigned CntTrackAck = 15;
  localparam int unsigned CntTrackNakSelective = 16;
  localparam int unsigned CntTrackNakGoback = 17;
  localparam int unsigned CntTrackAckUnsent = 18;
  localparam int unsigned CntRebuildDelivered = 19;
  localparam int unsigned CntRebuildDuplicate = 20;
  localparam int unsigned CntRebuildWindowDrop = 21;
  localparam int unsigned CntRebuildGap = 22;
  localparam int unsigned CntRebuildLateReplay = 23;
  localparam int unsigned CntMatchSelective = 24;
  localparam int unsigned CntMatchGoback = 25;
  localparam int unsigned CntMatchTimeout = 26;
  localparam int unsigned CntMatchMismatch = 27;
  localparam int unsigned CntMatchUnsent = 28;
  localparam int unsigned CntMatchNakNoReplay = 29;
  localparam int unsigned CntMatchNakUnseen = 30;
  localparam int unsigned CntFrameHeaders = 31;
  localparam int unsigned CntFrameError = 32;
  localparam int unsigned CntCheckUnchecked = 33;
  localparam int unsigned CntCheckCreditOverflow = 34;
  localparam int unsigned CntCheckTagReuse = 35;
  localparam int unsigned CntCheckUnexpected = 36;
  localparam int unsigned CntCheckLengthError = 37;
  localparam int unsigned CntCheckTimeout = 38;
  localparam int unsigned CntCheckUnverifiable = 39;

  // Each counter lives in the ring of its width: 48-bit flit totals, counters that move at most
  // once a cycle, counters that move at most once a flit, and counters that step by more than one
  typedef enum logic [1:0] {
    RING_WIDE  = 2'd0,
    RING_CYCLE = 2'd1,
    RING_FLIT  = 2'd2,
    RING_MULTI = 2'd3
  } ring_e;

  localparam ring_e CounterRing[DirCounters] = '{
      RING_WIDE,
      RING_CYCLE,
      RING_CYCLE,
      RING_CYCLE,
      RING_CYCLE,
      RING_WIDE,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_MULTI,
      RING_WIDE,
      RING_WIDE,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_WIDE,
      RING_FLIT,
      RING_CYCLE,
      RING_CYCLE,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_MULTI,
      RING_FLIT,
      RING_MULTI,
      RING_MULTI,
      RING_MULTI,
      RING_MULTI,
      RING_MULTI,
      RING_CYCLE,
      RING_MULTI
  };

  // Word offset of each counter in its direction block. A wide counter also takes the next word.
  localparam logic [5:0] CounterWord[DirCounters] = '{
      6'h00,
      6'h02,
      6'h03,
      6'h04,
      6'h05,
      6'h08,
      6'h0A,
      6'h0B,
      6'h0C,
      6'h0D,
      6'h0E,
      6'h10,
      6'h12,
      6'h14,
      6'h15,
      6'h16,
      6'h17,
      6'h18,
      6'h19,
      6'h1C,
      6'h1E,
      6'h1F,
      6'h20,
      6'h21,
      6'h22,
      6'h23,
      6'h24,
      6'h25,
      6'h26,
      6'h27,
      6'h28,
      6'h29,
      6'h2A,
      6'h2B,
      6'h2C,
      6'h2D,
      6'h2E,
      6'h2F,
      6'h30,
      6'h31
  };

  // Count the counters of one ring before counter c of a direction
  function automatic int unsigned ring_rank(input ring_e ring, input int unsigned c);
    int unsigned rank = 0;
    for (int unsigned i = 0; i < c; i++) begin
      if (CounterRing[i] == ring) rank++;
    end
    return rank;
  endfunction

  localparam int unsigned WidePerDir = ring_rank(RING_WIDE, DirCounters);
  localparam int unsigned CyclePerDir = ring_rank(RING_CYCLE, DirCounters);
  localparam int unsigned FlitPerDir = ring_rank(RING_FLIT, DirCounters);
  localparam int unsigned MultiPerDir = ring_rank(RING_MULTI, DirCounters);
  localparam int unsigned WideCounters = NumDir * WidePerDir;
  localparam int unsigned CycleCounters = NumDir * CyclePerDir;
  localparam int unsigned FlitCounters = NumDir * FlitPerDir;
  localparam int unsigned MultiCounters = NumDir * MultiPerDir + 1;
  localparam int unsigned LostIndex = MultiCounters - 1;
  localparam int unsigned LargerRing = (FlitCounters > MultiCounters) ? FlitCounters : MultiCounters;
  localparam int unsigned IndexW = $clog2(
      (LargerRing > CycleCounters) ? LargerRing : CycleCounters
  );

  // Blocks of 0x100 bytes, selected by paddr[11:8]
  localparam logic [3:0] DirBlockFirst = 4'h4;
  localparam logic [3:0] GlobalBlock = 4'h6;
  localparam logic [5:0] WordSnapshotTimeLo = 6'h00;
  localparam logic [5:0] WordSnapshotTimeHi = 6'h01;
  localparam logic [5:0] WordEventLost = 6'h02;

  logic  [       NumDir-1:0][DirCounters-1:0][StepW-1:0] step;
  logic  [ WideCounters-1:0]                             wide_step;
  logic  [CycleCounters-1:0]                             cycle_step;
  logic  [ FlitCounters-1:0]                             flit_step;
  logic  [MultiCounters-1:0][      StepW-1:0]            multi_step;
  logic  [       IndexW-1:0]                             read_index;
  ring_e                                                 read_ring;
  logic                                                  read_upper;
  logic                                                  read_time;
  logic                                                  read_wide_q;
  logic                                                  read_cycle_q;
  logic                                                  read_flit_q;
  logic                                                  read_multi_q;
  logic                                                  read_upper_q;
  logic                                                  read_time_q;
  logic                                                  read_hit_q;
  logic  [        WordW-1:0]                             wide_word;
  logic  [        WordW-1:0]                             time_word;
  logic  [        WideW-1:0]                             wide_value;
  logic  [       CycleW-1:0]                             cycle_value;
  logic  [        FlitW-1:0]                             flit_value;
  logic  [       MultiW-1:0]                             multi_value;
  logic                                                  shadow_clk;
  ts_t                                                   snapshot_time_n_q;
  logic  [              3:0]                             block;
  logic  [              5:0]                             offset;

  // Route each stat field to its counter
  for (genvar d = 0; d < NumDir; d++) begin : g_dir
    assign step[d][CntAlignFlit] = StepW'(align_regs_stat[d].flit);
    assign step[d][CntAlignOsBeat] = StepW'(align_regs_stat[d].os_beat);
    assign step[d][CntAlignAcquired] = StepW'(align_regs_stat[d].acquired);
    assign step[d][CntAlignLost] = StepW'(align_regs_stat[d].lost);
    assign step[d][CntAlignOverflow] = StepW'(align_regs_stat[d].overflow);
    assign step[d][CntCrcClean] = StepW'(crc_regs_stat[d].clean);
    assign step[d][CntCrcCorrected] = StepW'(crc_regs_stat[d].corrected);
    assign step[d][CntCrcUncorrectable] = StepW'(crc_regs_stat[d].uncorrectable);
    assign step[d][CntCrcMiscorrected] = StepW'(crc_regs_stat[d].miscorrected);
    assign step[d][CntCrcError] = StepW'(crc_regs_stat[d].crc_error);
    assign step[d][CntCrcSymbols] = StepW'(crc_regs_stat[d].symbols);
    assign step[d][CntTrackNew] = StepW'(track_regs_stat[d].new_flit);
    assign step[d][CntTrackIdle] = StepW'(track_regs_stat[d].idle_flit);
    assign step[d][CntTrackRepeat] = StepW'(track_regs_stat[d].repeat_flit);
    assign step[d][CntTrackReserved] = StepW'(track_regs_stat[d].reserved_flit);
    assign step[d][CntTrackAck] = StepW'(track_regs_stat[d].ack);
    assign step[d][CntTrackNakSelective] = StepW'(track_regs_stat[d].nak_selective);
    assign step[d][CntTrackNakGoback] = StepW'(track_regs_stat[d].nak_goback);
    assign step[d][CntTrackAckUnsent] = StepW'(track_regs_stat[d].ack_unsent);
    assign step[d][CntRebuildDelivered] = StepW'(rebuild_regs_stat[d].delivered);
    assign step[d][CntRebuildDuplicate] = StepW'(rebuild_regs_stat[d].duplicate);
    assign step[d][CntRebuildWindowDrop] = StepW'(rebuild_regs_stat[d].window_drop);
    assign step[d][CntRebuildGap] = StepW'(rebuild_regs_stat[d].gap);
    assign step[d][CntRebuildLateReplay] = StepW'(rebuild_regs_stat[d].late_replay);
    assign step[d][CntMatchSelective] = StepW'(match_regs_stat[d].selective);
    assign step[d][CntMatchGoback] = StepW'(match_regs_stat[d].goback);
    assign step[d][CntMatchTimeout] = StepW'(match_regs_stat[d].timeout);
    assign step[d][CntMatchMismatch] = StepW'(match_regs_stat[d].mismatch);
    assign step[d][CntMatchUnsent] = StepW'(match_regs_stat[d].unsent);
    assign step[d][CntMatchNakNoReplay] = StepW'(match_regs_stat[d].nak_no_replay);
    assign step[d][CntMatchNakUnseen] = StepW'(match_regs_stat[d].nak_unseen);
    assign step[d][CntFrameHeaders] = StepW'(frame_regs_stat[d].headers);
    assign step[d][CntFrameError] = StepW'(frame_regs_stat[d].framing_error);
    assign step[d][CntCheckUnchecked] = StepW'(frame_regs_stat[d].skipped)
        + StepW'(check_regs_stat[d].unchecked);
    assign step[d][CntCheckCreditOverflow] = StepW'(check_regs_stat[d].credit_overflow);
    assign step[d][CntCheckTagReuse] = StepW'(check_regs_stat[d].tag_reuse);
    assign step[d][CntCheckUnexpected] = StepW'(check_regs_stat[d].unexpected);
    assign step[d][CntCheckLengthError] = StepW'(check_regs_stat[d].length_error);
    assign step[d][CntCheckTimeout] = StepW'(check_regs_stat[d].timeout);
    assign step[d][CntCheckUnverifiable] = StepW'(check_regs_stat[d].unverifiable);

    // Place the counter in its ring, direction 0 first
    for (genvar c = 0; c < DirCounters; c++) begin : g_counter
      if (CounterRing[c] == RING_WIDE) begin : g_wide
        assign wide_step[d*WidePerDir+ring_rank(RING_WIDE, c)] = step[d][c][0];
      end else if (CounterRing[c] == RING_CYCLE) begin : g_cycle
        assign cycle_step[d*CyclePerDir+ring_rank(RING_CYCLE, c)] = step[d][c][0];
      end else if (CounterRing[c] == RING_FLIT) begin : g_flit
        assign flit_step[d*FlitPerDir+ring_rank(RING_FLIT, c)] = step[d][c][0];
      end else begin : g_multi
        assign multi_step[d*MultiPerDir+ring_rank(RING_MULTI, c)] = step[d][c];
      end
    end
  end

  assign multi_step[LostIndex] = StepW'(regs_stat_lost);

  blm_regs_ring #(
      .Counters(WideCounters),
      .Width   (WideW),
      .StepW   (1)
  ) u_wide_ring (
      .clk               (clk),
      .rst_n             (rst_n),
      .stat_ring_step    (wide_step),
      .stat_ring_clear   (regs_stat_clear),
      .stat_ring_snapshot(regs_stat_snapshot),
      .stat_ring_sample  (regs_stat_sample),
      .stat_ring_index   (read_index[$clog2(WideCounters)-1:0]),
      .ring_stat_value   (wide_value)
  );

  blm_regs_ring #(
      .Counters(CycleCounters),
      .Width   (CycleW),
      .StepW   (1)
  ) u_cycle_ring (
      .clk               (clk),
      .rst_n             (rst_n),
      .stat_ring_step    (cycle_step),
      .stat_ring_clear   (regs_stat_clear),
      .stat_ring_snapshot(regs_stat_snapshot),
      .stat_ring_sample  (regs_stat_sample),
      .stat_ring_index   (read_index[$clog2(CycleCounters)-1:0]),
      .ring_stat_value   (cycle_value)
  );

  blm_regs_ring #(
      .Counters(FlitCounters),
      .Width   (FlitW),
      .StepW   (1)
  ) u_flit_ring (
      .clk               (clk),
      .rst_n             (rst_n),
      .stat_ring_step    (flit_step),
      .stat_ring_clear   (regs_stat_clear),
      .stat_ring_snapshot(regs_stat_snapshot),
      .stat_ring_sample  (regs_stat_sample),
      .stat_ring_index   (read_index),
      .ring_stat_value   (flit_value)
  );

  blm_regs_ring #(
      .Counters(MultiCounters),
      .Width   (MultiW),
      .StepW   (StepW)
  ) u_multi_ring (
      .clk               (clk),
      .rst_n             (rst_n),
      .stat_ring_step    (multi_step),
      .stat_ring_clear   (regs_stat_clear),
      .stat_ring_snapshot(regs_stat_snapshot),
      .stat_ring_sample  (regs_stat_sample),
      .stat_ring_index   (read_index[$clog2(MultiCounters)-1:0]),
      .ring_stat_value   (multi_value)
  );

  // Record the time of the snapshot, held inverted like the ring shadows
  blm_clock_gate u_shadow_gate (
      .clk    (clk),
      .en     (regs_stat_snapshot || !rst_n),
      .test_en(1'b0),
      .gclk   (shadow_clk)
  );

  always_ff @(posedge shadow_clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_time_n_q <= '1;
    end else begin
      snapshot_time_n_q <= ~now;
    end
  end

  // Decode the word into a ring, an index and a half
  assign block  = regs_stat_word[9:6];
  assign offset = regs_stat_word[5:0];

  always_comb begin
    stat_regs_hit = 1'b0;
    read_ring = RING_WIDE;
    read_index = '0;
    read_upper = 1'b0;
    read_time = 1'b0;

    for (int unsigned d = 0; d < NumDir; d++) begin
      for (int unsigned c = 0; c < DirCounters; c++) begin
        if (block == DirBlockFirst + 4'(d) && (offset == CounterWord[c]
            || (CounterRing[c] == RING_WIDE && offset == CounterWord[c] + 6'd1))) begin
          stat_regs_hit = 1'b1;
          read_ring = CounterRing[c];
          read_upper = offset != CounterWord[c];
          case (CounterRing[c])
            RING_WIDE: read_index = IndexW'(d * WidePerDir + ring_rank(RING_WIDE, c));
            RING_CYCLE: read_index = IndexW'(d * CyclePerDir + ring_rank(RING_CYCLE, c));
            RING_FLIT: read_index = IndexW'(d * FlitPerDir + ring_rank(RING_FLIT, c));
            default: read_index = IndexW'(d * MultiPerDir + ring_rank(RING_MULTI, c));
          endcase
        end
      end
    end

    if (block == GlobalBlock) begin
      case (offset)
        WordSnapshotTimeLo: begin
          stat_regs_hit = 1'b1;
          read_time = 1'b1;
        end
        WordSnapshotTimeHi: begin
          stat_regs_hit = 1'b1;
          read_time = 1'b1;
          read_upper = 1'b1;
        end
        WordEventLost: begin
          stat_regs_hit = 1'b1;
          read_ring = RING_MULTI;
          read_index = IndexW'(LostIndex);
        end
        default: ;
      endcase
    end
  end

  // Keep the decoded read for the access phase, in which the rings give the value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wide_q  <= 1'b0;
      read_cycle_q <= 1'b0;
      read_flit_q  <= 1'b0;
      read_multi_q <= 1'b0;
      read_upper_q <= 1'b0;
      read_time_q  <= 1'b0;
      read_hit_q   <= 1'b0;
    end else if (regs_stat_sample) begin
      read_wide_q  <= stat_regs_hit && !read_time && (read_ring == RING_WIDE);
      read_cycle_q <= stat_regs_hit && !read_time && (read_ring == RING_CYCLE);
      read_flit_q  <= stat_regs_hit && !read_time && (read_ring == RING_FLIT);
      read_multi_q <= stat_regs_hit && !read_time && (read_ring == RING_MULTI);
      read_upper_q <= read_upper;
      read_time_q  <= read_time;
      read_hit_q   <= stat_regs_hit;
    end
  end

  // Combine the one selected source, every other one reading 0
  assign wide_word = read_upper_q ? WordW'(wide_value[WideW-1:WordW]) : wide_value[WordW-1:0];
  assign time_word = read_upper_q ? ~snapshot_time_n_q[TsW-1:WordW] : ~snapshot_time_n_q[WordW-1:0];

  assign stat_regs_rdata = ({WordW{read_wide_q}} & wide_word)
      | ({WordW{read_cycle_q}} & WordW'(cycle_value)) | ({WordW{read_flit_q}} & WordW'(flit_value))
      | ({WordW{read_multi_q}} & multi_value) | ({WordW{read_time_q}} & time_word);

endmodule
