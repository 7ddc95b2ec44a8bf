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
    input  logic          [ LostW-1:0] regs_stat_lost,
    input  logic                       regs_stat_snapshot,
    input  logic                       regs_stat_clear,
    input  logic          [       9:0] regs_stat_word,
    output logic          [      31:0] stat_regs_rdata,
    output logic                       stat_regs_hit
);

  localparam int unsigned WideW = 48;
  localparam int unsigned NarrowW = 32;
  localparam int unsigned SymbolsW = 2;

  // Counters of one direction
  localparam int unsigned DirCounters = 24;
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

  localparam int unsigned CounterWidth[DirCounters] = '{
      WideW,
      NarrowW,
      NarrowW,
      NarrowW,
      NarrowW,
      WideW,
      NarrowW,
      NarrowW,
      NarrowW,
      NarrowW,
      NarrowW,
      WideW,
      WideW,
      NarrowW,
      NarrowW,
      NarrowW,
      NarrowW,
      NarrowW,
      NarrowW,
      WideW,
      NarrowW,
      NarrowW,
      NarrowW,
      NarrowW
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
      6'h21
  };

  // Blocks of 0x100 bytes, selected by paddr[11:8]
  localparam logic [3:0] DirBlockFirst = 4'h4;
  localparam logic [3:0] GlobalBlock = 4'h6;
  localparam logic [5:0] WordSnapshotTimeLo = 6'h00;
  localparam logic [5:0] WordSnapshotTimeHi = 6'h01;
  localparam logic [5:0] WordEventLost = 6'h02;

  logic                                           shadow_clk;
  logic                                           shadow_en;
  logic [ NumDir-1:0][DirCounters-1:0]            step;
  logic [ NumDir-1:0][DirCounters-1:0][WideW-1:0] shadow;
  logic [NarrowW-1:0]                             event_lost_shadow;
  ts_t                                            snapshot_time_q;
  logic [        3:0]                             block;
  logic [        5:0]                             offset;

  // Gated clocks run while reset is asserted. A simulation that starts with reset already low
  // sees no falling edge, so the gated flops would otherwise keep their start values.
  assign shadow_en = regs_stat_snapshot || !rst_n;

  blm_clock_gate u_shadow_gate (
      .clk    (clk),
      .en     (shadow_en),
      .test_en(1'b0),
      .gclk   (shadow_clk)
  );

  for (genvar d = 0; d < NumDir; d++) begin : g_dir
    // Route each stat field to its counter
    assign step[d][CntAlignFlit] = align_regs_stat[d].flit;
    assign step[d][CntAlignOsBeat] = align_regs_stat[d].os_beat;
    assign step[d][CntAlignAcquired] = align_regs_stat[d].acquired;
    assign step[d][CntAlignLost] = align_regs_stat[d].lost;
    assign step[d][CntAlignOverflow] = align_regs_stat[d].overflow;
    assign step[d][CntCrcClean] = crc_regs_stat[d].clean;
    assign step[d][CntCrcCorrected] = crc_regs_stat[d].corrected;
    assign step[d][CntCrcUncorrectable] = crc_regs_stat[d].uncorrectable;
    assign step[d][CntCrcMiscorrected] = crc_regs_stat[d].miscorrected;
    assign step[d][CntCrcError] = crc_regs_stat[d].crc_error;
    assign step[d][CntCrcSymbols] = crc_regs_stat[d].symbols[0];
    assign step[d][CntTrackNew] = track_regs_stat[d].new_flit;
    assign step[d][CntTrackIdle] = track_regs_stat[d].idle_flit;
    assign step[d][CntTrackRepeat] = track_regs_stat[d].repeat_flit;
    assign step[d][CntTrackReserved] = track_regs_stat[d].reserved_flit;
    assign step[d][CntTrackAck] = track_regs_stat[d].ack;
    assign step[d][CntTrackNakSelective] = track_regs_stat[d].nak_selective;
    assign step[d][CntTrackNakGoback] = track_regs_stat[d].nak_goback;
    assign step[d][CntTrackAckUnsent] = track_regs_stat[d].ack_unsent;
    assign step[d][CntRebuildDelivered] = rebuild_regs_stat[d].delivered;
    assign step[d][CntRebuildDuplicate] = rebuild_regs_stat[d].duplicate;
    assign step[d][CntRebuildWindowDrop] = rebuild_regs_stat[d].window_drop;
    assign step[d][CntRebuildGap] = rebuild_regs_stat[d].gap;
    assign step[d][CntRebuildLateReplay] = rebuild_regs_stat[d].late_replay;

    for (genvar c = 0; c < DirCounters; c++) begin : g_counter
      localparam int unsigned Width = CounterWidth[c];

      logic             live_clk;
      logic             live_en;
      logic [Width-1:0] live_q;
      logic [Width-1:0] live_next;
      logic [Width-1:0] shadow_n_q;

      // Clock the counter only for a clear or an increment below all ones
      if (c == CntCrcSymbols) begin : g_symbols
        logic [Width:0] live_sum;

        logic [SymbolsW-1:0] symbols;

        assign symbols   = {crc_regs_stat[d].symbols[1], step[d][c]};
        assign live_en   = regs_stat_clear || !rst_n || ((symbols != '0) && !(&live_q));
        assign live_sum  = {1'b0, live_q} + (Width + 1)'(symbols);
        assign live_next = live_sum[Width] ? '1 : live_sum[Width-1:0];
      end else begin : g_single
        assign live_en   = regs_stat_clear || !rst_n || (step[d][c] && !(&live_q));
        assign live_next = live_q + Width'(1);
      end

      blm_clock_gate u_live_gate (
          .clk    (clk),
          .en     (live_en),
          .test_en(1'b0),
          .gclk   (live_clk)
      );

      always_ff @(posedge live_clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q <= '0;
        end else begin
          live_q <= regs_stat_clear ? '0 : live_next;
        end
      end

      // The library flops have only an inverted output, so the shadow holds the complement and
      // both the copy and the read take that output without an inverter
      always_ff @(posedge shadow_clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_n_q <= '1;
        end else begin
          shadow_n_q <= ~live_q;
        end
      end

      assign shadow[d][c] = WideW'(~shadow_n_q);
    end
  end

  // Count lost events, several in one cycle
  logic               lost_clk;
  logic               lost_en;
  logic [NarrowW-1:0] lost_q;
  logic [  NarrowW:0] lost_sum;
  logic [NarrowW-1:0] lost_shadow_n_q;

  assign lost_en  = regs_stat_clear || !rst_n || ((regs_stat_lost != '0) && !(&lost_q));
  assign lost_sum = {1'b0, lost_q} + (NarrowW + 1)'(regs_stat_lost);

  blm_clock_gate u_lost_gate (
      .clk    (clk),
      .en     (lost_en),
      .test_en(1'b0),
      .gclk   (lost_clk)
  );

  always_ff @(posedge lost_clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else if (regs_stat_clear) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_sum[NarrowW] ? '1 : lost_sum[NarrowW-1:0];
    end
  end

  always_ff @(posedge shadow_clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_shadow_n_q <= '1;
    end else begin
      lost_shadow_n_q <= ~lost_q;
    end
  end

  assign event_lost_shadow = ~lost_shadow_n_q;

  // Record the time of the snapshot
  always_ff @(posedge shadow_clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_time_q <= '0;
    end else begin
      snapshot_time_q <= now;
    end
  end

  // Read the shadows
  assign block  = regs_stat_word[9:6];
  assign offset = regs_stat_word[5:0];

  always_comb begin
    stat_regs_rdata = '0;
    stat_regs_hit   = 1'b0;

    for (int unsigned d = 0; d < NumDir; d++) begin
      for (int unsigned c = 0; c < DirCounters; c++) begin
        if (block == DirBlockFirst + 4'(d) && offset == CounterWord[c]) begin
          stat_regs_rdata = stat_regs_rdata | shadow[d][c][NarrowW-1:0];
          stat_regs_hit   = 1'b1;
        end
        if (CounterWidth[c] == WideW && block == DirBlockFirst + 4'(d)
            && offset == CounterWord[c] + 6'd1) begin
          stat_regs_rdata = stat_regs_rdata | NarrowW'(shadow[d][c][WideW-1:NarrowW]);
          stat_regs_hit   = 1'b1;
        end
      end
    end

    if (block == GlobalBlock) begin
      case (offset)
        WordSnapshotTimeLo: begin
          stat_regs_rdata = snapshot_time_q[NarrowW-1:0];
          stat_regs_hit   = 1'b1;
        end
        WordSnapshotTimeHi: begin
          stat_regs_rdata = snapshot_time_q[TsW-1:NarrowW];
          stat_regs_hit   = 1'b1;
        end
        WordEventLost: begin
          stat_regs_rdata = event_lost_shadow;
          stat_regs_hit   = 1'b1;
        end
        default: ;
      endcase
    end
  end

endmodule
