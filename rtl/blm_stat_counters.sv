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
    input  logic                       regs_stat_snapshot_setup,
    input  logic                       regs_stat_clear_setup,
    input  logic                       regs_stat_sample,
    input  logic          [       9:0] regs_stat_word,
    output logic          [      31:0] stat_regs_rdata,
    output logic                       stat_regs_hit
);

  // Widths of the widest counter, of a read word and of a unit's largest step
  localparam int unsigned WideW = 48;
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

  // Each counter lives in the ring of its width and step: 48-bit flit totals, 32-bit traffic
  // counters that step by more than one, 25-bit counters of at most one a flit, and 16-bit
  // fault and violation counters of single and multiple steps
  localparam int unsigned Rings = 5;

  typedef enum logic [2:0] {
    RING_WIDE        = 3'd0,
    RING_TRAFFIC     = 3'd1,
    RING_FLIT        = 3'd2,
    RING_FAULT       = 3'd3,
    RING_FAULT_MULTI = 3'd4
  } ring_e;

  localparam int unsigned RingWidth[Rings] = '{48, 32, 25, 16, 16};
  localparam int unsigned RingStepW[Rings] = '{1, 6, 1, 1, 4};

  localparam ring_e CounterRing[DirCounters] = '{
      RING_WIDE,
      RING_TRAFFIC,
      RING_FAULT,
      RING_FAULT,
      RING_FAULT,
      RING_WIDE,
      RING_FLIT,
      RING_FAULT,
      RING_FAULT,
      RING_FAULT,
      RING_TRAFFIC,
      RING_WIDE,
      RING_WIDE,
      RING_FLIT,
      RING_FAULT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FAULT,
      RING_WIDE,
      RING_FLIT,
      RING_FAULT,
      RING_FAULT,
      RING_FAULT,
      RING_FLIT,
      RING_FLIT,
      RING_FLIT,
      RING_FAULT,
      RING_FAULT,
      RING_FAULT,
      RING_FAULT,
      RING_TRAFFIC,
      RING_FAULT,
      RING_TRAFFIC,
      RING_FAULT_MULTI,
      RING_FAULT_MULTI,
      RING_FAULT_MULTI,
      RING_FAULT_MULTI,
      RING_FAULT,
      RING_FAULT_MULTI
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

  // Size each ring for both directions
  function automatic int unsigned ring_counters(input ring_e ring);
    return NumDir * ring_rank(ring, DirCounters);
  endfunction

  // Size the read index for the largest ring
  function automatic int unsigned largest_ring();
    int unsigned largest = 0;
    for (int unsigned r = 0; r < Rings; r++) begin
      if (ring_counters(ring_e'(r)) > largest) largest = ring_counters(ring_e'(r));
    end
    return largest;
  endfunction

  localparam int unsigned IndexW = $clog2(largest_ring());

  // Blocks of 0x100 bytes, selected by paddr[11:8]
  localparam logic [3:0] DirBlockFirst = 4'h4;
  localparam logic [3:0] GlobalBlock = 4'h6;
  localparam logic [5:0] WordSnapshotTimeLo = 6'h00;
  localparam logic [5:0] WordSnapshotTimeHi = 6'h01;
  localparam logic [5:0] WordEventLost = 6'h02;
  localparam int unsigned LostCountW = 16;

  logic  [NumDir-1:0][DirCounters-1:0][StepW-1:0] step;
  logic  [ Rings-1:0][      WideW-1:0]            ring_value;
  logic  [ Rings-1:0]                             read_ring_q;
  logic  [IndexW-1:0]                             read_index;
  ring_e                                          read_ring;
  logic                                           read_upper;
  logic                                           read_time;
  logic                                           read_lost;
  logic                                           read_upper_q;
  logic                                           read_time_q;
  logic                                           read_lost_q;
  logic                                           read_hit_q;
  logic  [ WideW-1:0]                             selected_value;
  logic  [ WordW-1:0]                             counter_word;
  logic  [ WordW-1:0]                             time_word;
  logic                                           shadow_clk;
  ts_t                                            snapshot_time_q;
  logic  [LostCountW-1:0]                         lost_count_q;
  logic  [LostCountW-1:0]                         lost_shadow_q;
  logic  [       3:0]                             block;
  logic  [       5:0]                             offset;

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
  end

  // Place each counter in its ring, direction 0 first. The rings take the units' pulses as they
  // come and act on a snapshot or a clear a cycle ahead, as the CTRL write leaves its setup
  // phase, which gives the counts that the pulses registered once would give at the write's
  // completion.
  for (genvar r = 0; r < Rings; r++) begin : g_ring
    localparam int unsigned Counters = ring_counters(ring_e'(r));
    localparam int unsigned PerDir = ring_rank(ring_e'(r), DirCounters);
    localparam int unsigned RingW = RingWidth[r];
    localparam int unsigned RingStep = RingStepW[r];

    logic [Counters-1:0][RingStep-1:0] ring_step;
    logic [   RingW-1:0]               value;

    for (genvar d = 0; d < NumDir; d++) begin : g_dir
      for (genvar c = 0; c < DirCounters; c++) begin : g_counter
        if (CounterRing[c] == ring_e'(r)) begin : g_member
          assign ring_step[d*PerDir+ring_rank(ring_e'(r), c)] = step[d][c][RingStep-1:0];
        end
      end
    end

    // Skip the sample of the CTRL write that takes the snapshot, which reads no counter
    blm_regs_ring #(
        .Counters(Counters),
        .Width   (RingW),
        .StepW   (RingStep)
    ) u_ring (
        .clk               (clk),
        .rst_n             (rst_n),
        .stat_ring_step    (ring_step),
        .stat_ring_clear   (regs_stat_clear_setup),
        .stat_ring_snapshot(regs_stat_snapshot_setup),
        .stat_ring_sample  (regs_stat_sample && !regs_stat_snapshot_setup),
        .stat_ring_index   (read_index[$clog2(Counters)-1:0]),
        .ring_stat_value   (value)
    );

    assign ring_value[r] = WideW'(value);
  end

  // Count lost events apart from the rings. A loss reaches the bank only in the cycle after it
  // happens, too late for the setup phase, so this counter acts on a snapshot or a clear as the
  // write completes.
  logic                lost_clk;
  logic [LostCountW:0] lost_sum;

  assign lost_sum = {1'b0, lost_count_q} + (LostCountW + 1)'(regs_stat_lost);

  blm_clock_gate u_lost_gate (
      .clk    (clk),
      .en     (regs_stat_clear || (regs_stat_lost != '0) || !rst_n),
      .test_en(1'b0),
      .gclk   (lost_clk)
  );

  always_ff @(posedge lost_clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_count_q <= '0;
    end else if (regs_stat_clear) begin
      lost_count_q <= '0;
    end else begin
      lost_count_q <= lost_sum[LostCountW] ? '1 : lost_sum[LostCountW-1:0];
    end
  end

  // Record the time of the snapshot and the lost events
  blm_clock_gate u_shadow_gate (
      .clk    (clk),
      .en     (regs_stat_snapshot || !rst_n),
      .test_en(1'b0),
      .gclk   (shadow_clk)
  );

  always_ff @(posedge shadow_clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_time_q <= '0;
      lost_shadow_q   <= '0;
    end else begin
      snapshot_time_q <= now;
      lost_shadow_q   <= lost_count_q;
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
    read_lost = 1'b0;

    for (int unsigned d = 0; d < NumDir; d++) begin
      for (int unsigned c = 0; c < DirCounters; c++) begin
        if (block == DirBlockFirst + 4'(d) && (offset == CounterWord[c]
            || (CounterRing[c] == RING_WIDE && offset == CounterWord[c] + 6'd1))) begin
          stat_regs_hit = 1'b1;
          read_ring = CounterRing[c];
          read_upper = offset != CounterWord[c];
          read_index =
              IndexW'(d * ring_rank(CounterRing[c], DirCounters) + ring_rank(CounterRing[c], c));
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
          read_lost = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Keep the decoded read for the access phase, in which the rings give the value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ring_q  <= '0;
      read_upper_q <= 1'b0;
      read_time_q  <= 1'b0;
      read_lost_q  <= 1'b0;
      read_hit_q   <= 1'b0;
    end else if (regs_stat_sample) begin
      for (int unsigned r = 0; r < Rings; r++) begin
        read_ring_q[r] <= stat_regs_hit && !read_time && !read_lost && (read_ring == ring_e'(r));
      end
      read_upper_q <= read_upper;
      read_time_q  <= read_time;
      read_lost_q  <= read_lost;
      read_hit_q   <= stat_regs_hit;
    end
  end

  // Combine the one selected source, every other one reading 0
  always_comb begin
    selected_value = '0;
    for (int unsigned r = 0; r < Rings; r++) begin
      selected_value = selected_value | ({WideW{read_ring_q[r]}} & ring_value[r]);
    end
  end

  assign counter_word = read_upper_q ? WordW'(selected_value[WideW-1:WordW])
      : selected_value[WordW-1:0];
  assign time_word = read_upper_q ? snapshot_time_q[TsW-1:WordW] : snapshot_time_q[WordW-1:0];

  assign stat_regs_rdata = counter_word | ({WordW{read_time_q}} & time_word) |
      ({WordW{read_lost_q}} & WordW'(lost_shadow_q));

endmodule
