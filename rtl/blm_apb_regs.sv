// APB register file

module blm_apb_regs
  import blm_pkg::*;
#(
    parameter int unsigned Sources = 6
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  ts_t                         now,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    // Leave address bits 1:0, data and strobes above the implemented fields, and pprot undecoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [       11:0] paddr,
    input  logic          [       31:0] pwdata,
    input  logic          [        3:0] pstrb,
    input  logic          [        2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [       31:0] prdata,
    output logic                        pready,
    output logic                        pslverr,
    output cfg_link_t                   regs_all_cfg,
    output logic                        regs_all_flush,
    output logic                        regs_host_irq,
    input  align_status_t [ NumDir-1:0] align_regs_status,
    input  align_stat_t   [ NumDir-1:0] align_regs_stat,
    input  crc_stat_t     [ NumDir-1:0] crc_regs_stat,
    input  track_stat_t   [ NumDir-1:0] track_regs_stat,
    input  rebuild_stat_t [ NumDir-1:0] rebuild_regs_stat,
    input  match_stat_t   [ NumDir-1:0] match_regs_stat,
    input  frame_stat_t   [ NumDir-1:0] frame_regs_stat,
    input  check_stat_t   [ NumDir-1:0] check_regs_stat,
    input  event_t                      merge_regs_event,
    input  logic          [Sources-1:0] merge_regs_lost,
    input  reg_rsp_t                    trig_regs_rsp,
    input  reg_rsp_t                    cap_regs_rsp,
    input  logic                        trig_regs_fired,
    input  logic                        cap_regs_stopped,
    output cfg_check_t                  regs_all_cfg_check,
    output reg_req_t                    regs_trig_req,
    output reg_req_t                    regs_cap_req
);

  // Register words (byte offset / 4)
  localparam logic [9:0] WordId = 10'h000;
  localparam logic [9:0] WordCtrl = 10'h001;
  localparam logic [9:0] WordAlignCfg = 10'h002;
  localparam logic [9:0] WordReseedCfg = 10'h003;
  localparam logic [9:0] WordStatus = 10'h004;
  localparam logic [9:0] WordIrqStatus = 10'h005;
  localparam logic [9:0] WordIrqEnable = 10'h006;
  localparam logic [9:0] WordEvlogStatus = 10'h008;
  localparam logic [9:0] WordEvlogEvent = 10'h009;
  localparam logic [9:0] WordEvlogTsLo = 10'h00A;
  localparam logic [9:0] WordEvlogTsHi = 10'h00B;
  localparam logic [9:0] WordEvlogPop = 10'h00C;
  localparam logic [9:0] WordNakTimeout = 10'h010;
  localparam logic [9:0] WordCplTick = 10'h011;
  localparam logic [9:0] WordCheckCtrl = 10'h012;
  localparam logic [9:0] WordCreditPool = 10'h013;

  // Blocks answered by the trigger and the capture ring, selected by paddr[11:8]
  localparam logic [3:0] BlockTrigger = 4'h1;
  localparam logic [3:0] BlockCapture = 4'h2;
  localparam logic [3:0] BlockWindow = 4'h7;

  localparam logic [31:0] IdValue = 32'h424C_4D01;

  // CTRL bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlFlush = 1;
  localparam int unsigned CtrlSnapshot = 2;
  localparam int unsigned CtrlClearStats = 3;

  // Configuration reset values
  localparam logic [7:0] UncorrLimitReset = 8'd8;
  localparam logic [15:0] ReseedCyclesReset = 16'd2048;
  localparam int unsigned TimerW = 24;
  localparam logic [TimerW-1:0] NakTimeoutReset = 24'h004000;
  localparam logic [TimerW-1:0] CplTickReset = 24'h001000;
  localparam logic [CreditLimitW-1:0] CreditPoolReset = 16'h4000;
  localparam int unsigned PoolClasses = 3;

  // CHECK_CTRL bits
  localparam int unsigned CheckCreditEn = 0;
  localparam int unsigned CheckTagEn = 1;
  localparam int unsigned CheckSeqEn = 2;
  localparam int unsigned CheckBits = 3;

  // Interrupt bits
  localparam int unsigned IrqBits = 12;
  localparam int unsigned IrqEventLogged = 0;
  localparam int unsigned IrqEventLost = 1;
  localparam int unsigned IrqAlignLost = 2;
  localparam int unsigned IrqGap = 4;
  localparam int unsigned IrqFlitError = 6;
  localparam int unsigned IrqAckUnsent = 7;
  localparam int unsigned IrqTriggerFired = 8;
  localparam int unsigned IrqCaptureStopped = 9;
  localparam int unsigned IrqSequence = 10;
  localparam int unsigned IrqProtocol = 11;

  // Event log
  localparam int unsigned LogDepth = 4;
  localparam int unsigned LogPtrW = $clog2(LogDepth);
  localparam int unsigned LogFillW = LogPtrW + 1;
  localparam int unsigned LostW = $clog2(Sources + NumDir + 2);
  localparam int unsigned StatusDirW = 8;

  typedef struct packed {
    event_code_e code;
    dir_t        dir;
    seq_t        seq;
    logic [7:0]  count;
    ts_t         ts;
  } log_entry_t;

  // APB transfer
  logic                                  ready_q;
  logic                                  access;
  logic                                  write_access;
  logic                                  transfer_pending;
  logic          [                  9:0] word;
  logic          [                 31:0] read_data;
  logic                                  read_hit;
  logic          [                 31:0] prdata_q;
  logic                                  error_q;
  logic                                  trig_block;
  logic                                  cap_block;
  logic                                  unit_setup;
  logic                                  trig_selected_q;
  logic                                  cap_selected_q;

  // Control and configuration
  logic                                  ctrl_write;
  logic          [                 31:0] pwdata_n;
  logic          [                  3:0] lane_write;
  logic                                  enable_q;
  logic                                  flush_q;
  logic                                  snapshot;
  logic                                  clear_stats;
  logic                                  ctrl_setup;
  logic                                  snapshot_setup;
  logic                                  clear_setup;
  logic          [                  7:0] uncorr_limit_q;
  logic          [                 15:0] reseed_cycles_q;
  logic          [           TimerW-1:0] nak_timeout_q;
  logic          [           TimerW-1:0] cpl_tick_q;
  logic          [        CheckBits-1:0] check_ctrl_q;
  logic [PoolClasses-1:0][NumDir-1:0][CreditLimitW-1:0] credit_pool_q;
  logic                                  enable_n_q;
  logic          [                  7:0] uncorr_limit_n_q;
  logic          [                 15:0] reseed_cycles_n_q;
  logic          [           TimerW-1:0] nak_timeout_n_q;
  logic          [           TimerW-1:0] cpl_tick_n_q;
  logic          [        CheckBits-1:0] check_ctrl_n_q;
  logic [PoolClasses-1:0][NumDir-1:0][CreditLimitW-1:0] credit_pool_n_q;

  // Interrupt causes in the units' statistics pulses, before the check enables
  typedef struct packed {
    logic [NumDir-1:0] align_lost;
    logic [NumDir-1:0] gap;
    logic [NumDir-1:0] event_lost;
    logic              flit_error;
    logic              ack_unsent;
    logic              sequence_error;
    logic              framing_error;
    logic              credit_overflow;
    logic              tag_error;
  } stat_cause_t;

  // Unit status and interrupt causes, registered once
  align_status_t [           NumDir-1:0] align_status_s1;
  stat_cause_t                           stat_cause;
  stat_cause_t                           stat_cause_s1;
  logic                                  trig_fired_s1;
  logic                                  cap_stopped_s1;

  // Interrupts
  logic          [          IrqBits-1:0] irq_status_q;
  logic          [          IrqBits-1:0] irq_enable_q;
  logic          [          IrqBits-1:0] irq_enable_n_q;
  logic          [          IrqBits-1:0] irq_set;
  logic          [          IrqBits-1:0] irq_clear;

  // Event log
  log_entry_t                            log_row_q        [LogDepth];
  logic          [         LogDepth-1:0] log_row_write;
  logic          [          LogPtrW-1:0] log_write_ptr_q;
  logic          [          LogPtrW-1:0] log_read_ptr_q;
  logic          [         LogFillW-1:0] log_fill_q;
  logic                                  log_push;
  logic                                  log_pop;
  logic                                  log_lost;
  log_entry_t                            log_head;
  logic          [            LostW-1:0] lost_increment;

  // Statistics readout
  logic          [                 31:0] stat_regs_rdata;
  logic                                  stat_regs_hit;
  logic          [NumDir*StatusDirW-1:0] status_word;

  // Accept transfers only once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign word = paddr[11:2];
  assign access = psel && penable && ready_q;
  assign write_access = access && pwrite;
  assign transfer_pending = psel && !access;

  // Decode CTRL writes
  assign ctrl_write = write_access && (word == WordCtrl) && pstrb[0];
  assign snapshot = ctrl_write && pwdata[CtrlSnapshot];
  assign clear_stats = ctrl_write && pwdata[CtrlClearStats];

  // Decode them again in the setup phase for the counters that act a cycle ahead
  assign ctrl_setup = unit_setup && pwrite && (word == WordCtrl) && pstrb[0];
  assign snapshot_setup = ctrl_setup && pwdata[CtrlSnapshot];
  assign clear_setup = ctrl_setup && pwdata[CtrlClearStats];

  // Keep the configuration inverted behind gated clocks. Every byte then loads the one shared
  // inverted write data without a hold mux, and its inverted output gives the true value.
  assign pwdata_n = ~pwdata;

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane_write
    assign lane_write[lane] = write_access && pstrb[lane];
  end

  logic enable_clk;

  blm_clock_gate u_enable_gate (
      .clk    (clk),
      .en     (ctrl_write || !rst_n),
      .test_en(1'b0),
      .gclk   (enable_clk)
  );

  always_ff @(posedge enable_clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_n_q <= 1'b0;
    end else begin
      enable_n_q <= pwdata_n[CtrlEnable];
    end
  end

  assign enable_q = !enable_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= ctrl_write && pwdata[CtrlFlush];
    end
  end

  // Write the configuration byte by byte
  logic uncorr_limit_clk;

  blm_clock_gate u_uncorr_limit_gate (
      .clk    (clk),
      .en     ((lane_write[0] && (word == WordAlignCfg)) || !rst_n),
      .test_en(1'b0),
      .gclk   (uncorr_limit_clk)
  );

  always_ff @(posedge uncorr_limit_clk or negedge rst_n) begin
    if (!rst_n) begin
      uncorr_limit_n_q <= ~UncorrLimitReset;
    end else begin
      uncorr_limit_n_q <= pwdata_n[7:0];
    end
  end

  assign uncorr_limit_q = ~uncorr_limit_n_q;

  for (genvar lane = 0; lane < 2; lane++) begin : g_reseed_lane
    logic       lane_clk;
    logic [7:0] byte_n_q;

    blm_clock_gate u_lane_gate (
        .clk    (clk),
        .en     ((lane_write[lane] && (word == WordReseedCfg)) || !rst_n),
        .test_en(1'b0),
        .gclk   (lane_clk)
    );

    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        byte_n_q <= ~ReseedCyclesReset[8*lane+:8];
      end else begin
        byte_n_q <= pwdata_n[8*lane+:8];
      end
    end

    assign reseed_cycles_n_q[8*lane+:8] = byte_n_q;
  end

  assign reseed_cycles_q = ~reseed_cycles_n_q;

  assign regs_all_cfg = '{
          enable: enable_q,
          uncorrectable_limit: uncorr_limit_q,
          reseed_cycles: reseed_cycles_q
      };
  assign regs_all_flush = flush_q;

  // Write the matcher and checker timers byte by byte
  for (genvar lane = 0; lane < TimerW / 8; lane++) begin : g_timer_lane
    logic       nak_clk;
    logic       cpl_clk;
    logic [7:0] nak_byte_n_q;
    logic [7:0] cpl_byte_n_q;

    blm_clock_gate u_nak_gate (
        .clk    (clk),
        .en     ((lane_write[lane] && (word == WordNakTimeout)) || !rst_n),
        .test_en(1'b0),
        .gclk   (nak_clk)
    );

    always_ff @(posedge nak_clk or negedge rst_n) begin
      if (!rst_n) begin
        nak_byte_n_q <= ~NakTimeoutReset[8*lane+:8];
      end else begin
        nak_byte_n_q <= pwdata_n[8*lane+:8];
      end
    end

    assign nak_timeout_n_q[8*lane+:8] = nak_byte_n_q;

    blm_clock_gate u_cpl_gate (
        .clk    (clk),
        .en     ((lane_write[lane] && (word == WordCplTick)) || !rst_n),
        .test_en(1'b0),
        .gclk   (cpl_clk)
    );

    always_ff @(posedge cpl_clk or negedge rst_n) begin
      if (!rst_n) begin
        cpl_byte_n_q <= ~CplTickReset[8*lane+:8];
      end else begin
        cpl_byte_n_q <= pwdata_n[8*lane+:8];
      end
    end

    assign cpl_tick_n_q[8*lane+:8] = cpl_byte_n_q;
  end

  assign nak_timeout_q = ~nak_timeout_n_q;
  assign cpl_tick_q = ~cpl_tick_n_q;

  logic check_ctrl_clk;

  blm_clock_gate u_check_ctrl_gate (
      .clk    (clk),
      .en     ((lane_write[0] && (word == WordCheckCtrl)) || !rst_n),
      .test_en(1'b0),
      .gclk   (check_ctrl_clk)
  );

  always_ff @(posedge check_ctrl_clk or negedge rst_n) begin
    if (!rst_n) begin
      check_ctrl_n_q <= '0;
    end else begin
      check_ctrl_n_q <= pwdata_n[CheckBits-1:0];
    end
  end

  assign check_ctrl_q = ~check_ctrl_n_q;

  // Write the credit pools byte by byte, one register per class
  for (genvar k = 0; k < PoolClasses; k++) begin : g_pool
    for (genvar lane = 0; lane < 4; lane++) begin : g_lane
      logic       lane_clk;
      logic [7:0] byte_n_q;

      blm_clock_gate u_lane_gate (
          .clk    (clk),
          .en     ((lane_write[lane] && (word == WordCreditPool + 10'(k))) || !rst_n),
          .test_en(1'b0),
          .gclk   (lane_clk)
      );

      always_ff @(posedge lane_clk or negedge rst_n) begin
        if (!rst_n) begin
          byte_n_q <= ~CreditPoolReset[8*(lane%2)+:8];
        end else begin
          byte_n_q <= pwdata_n[8*lane+:8];
        end
      end

      assign credit_pool_n_q[k][lane/2][8*(lane%2)+:8] = byte_n_q;
    end
  end

  assign credit_pool_q = ~credit_pool_n_q;

  assign regs_all_cfg_check = '{
          nak_timeout: nak_timeout_q,
          cpl_tick: cpl_tick_q,
          credit_en: check_ctrl_q[CheckCreditEn],
          tag_en: check_ctrl_q[CheckTagEn],
          seq_en: check_ctrl_q[CheckSeqEn],
          credit_pool: credit_pool_q
      };

  // Pass transfers of the trigger and capture blocks to their units
  assign trig_block = word[9:6] == BlockTrigger;
  assign cap_block = (word[9:6] == BlockCapture) || (word[9:6] == BlockWindow);

  // A transfer waiting in reset gets its setup in the one cycle between the release of the
  // reset and the rise of pready, so every transfer out of reset sees exactly one setup
  assign unit_setup = transfer_pending && rst_n;

  assign regs_trig_req = '{
          setup: unit_setup && trig_block,
          write: write_access && trig_block,
          addr: word,
          wdata: pwdata,
          wstrb: pstrb
      };
  assign regs_cap_req = '{
          setup: unit_setup && cap_block,
          write: write_access && cap_block,
          addr: word,
          wdata: pwdata,
          wstrb: pstrb
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_selected_q <= 1'b0;
      cap_selected_q  <= 1'b0;
    end else if (transfer_pending) begin
      trig_selected_q <= trig_block;
      cap_selected_q  <= cap_block;
    end
  end

  // Gather the interrupt causes of both directions
  always_comb begin
    stat_cause = '0;
    for (int unsigned d = 0; d < NumDir; d++) begin
      stat_cause.align_lost[d] = align_regs_stat[d].lost;
      stat_cause.gap[d] = rebuild_regs_stat[d].gap;
      stat_cause.event_lost[d] = check_regs_stat[d].event_lost;
      stat_cause.flit_error |= crc_regs_stat[d].uncorrectable || crc_regs_stat[d].miscorrected;
      stat_cause.ack_unsent |= track_regs_stat[d].ack_unsent;
      stat_cause.sequence_error |= match_regs_stat[d].mismatch || match_regs_stat[d].unsent ||
          match_regs_stat[d].nak_no_replay;
      stat_cause.framing_error |= frame_regs_stat[d].framing_error;
      stat_cause.credit_overflow |= check_regs_stat[d].credit_overflow != '0;
      stat_cause.tag_error |= (check_regs_stat[d].tag_reuse != '0) ||
          (check_regs_stat[d].unexpected != '0) || (check_regs_stat[d].length_error != '0) ||
          check_regs_stat[d].timeout;
    end
  end

  // Register the alignment status and the interrupt causes. The statistics counters take the
  // units' pulses themselves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_status_s1 <= '0;
      stat_cause_s1   <= '0;
      trig_fired_s1   <= 1'b0;
      cap_stopped_s1  <= 1'b0;
    end else begin
      align_status_s1 <= align_regs_status;
      stat_cause_s1   <= stat_cause;
      trig_fired_s1   <= trig_regs_fired;
      cap_stopped_s1  <= cap_regs_stopped;
    end
  end

  // Collect interrupt causes, applying the check enables as they are now
  always_comb begin
    irq_set = '0;
    irq_set[IrqEventLogged] = log_push;
    irq_set[IrqEventLost] = (merge_regs_lost != '0) || log_lost ||
        (stat_cause_s1.event_lost != '0);
    irq_set[IrqAlignLost+:NumDir] = stat_cause_s1.align_lost;
    irq_set[IrqGap+:NumDir] = stat_cause_s1.gap;
    irq_set[IrqFlitError] = stat_cause_s1.flit_error;
    irq_set[IrqAckUnsent] = check_ctrl_q[CheckSeqEn] && stat_cause_s1.ack_unsent;
    irq_set[IrqTriggerFired] = trig_fired_s1;
    irq_set[IrqCaptureStopped] = cap_stopped_s1;
    irq_set[IrqSequence] = check_ctrl_q[CheckSeqEn] && stat_cause_s1.sequence_error;
    irq_set[IrqProtocol] = stat_cause_s1.framing_error ||
        (check_ctrl_q[CheckCreditEn] && stat_cause_s1.credit_overflow) ||
        (check_ctrl_q[CheckTagEn] && stat_cause_s1.tag_error);
  end

  // Let a new cause win over a write-1-to-clear in the same cycle
  for (genvar b = 0; b < IrqBits; b++) begin : g_irq_bit
    assign irq_clear[b] = write_access && (word == WordIrqStatus) && pstrb[b/8] && pwdata[b];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_set != '0) || (irq_clear != '0)) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  for (genvar lane = 0; lane < (IrqBits + 7) / 8; lane++) begin : g_irq_enable_lane
    localparam int unsigned LaneBits = (IrqBits - 8 * lane < 8) ? IrqBits - 8 * lane : 8;
    logic                lane_clk;
    logic [LaneBits-1:0] bits_n_q;

    blm_clock_gate u_lane_gate (
        .clk    (clk),
        .en     ((lane_write[lane] && (word == WordIrqEnable)) || !rst_n),
        .test_en(1'b0),
        .gclk   (lane_clk)
    );

    always_ff @(posedge lane_clk or negedge rst_n) begin
      if (!rst_n) begin
        bits_n_q <= '1;
      end else begin
        bits_n_q <= pwdata_n[8*lane+:LaneBits];
      end
    end

    assign irq_enable_n_q[8*lane+:LaneBits] = bits_n_q;
  end

  assign irq_enable_q = ~irq_enable_n_q;

  assign regs_host_irq = (irq_status_q & irq_enable_q) != '0;

  // Log merged events, using the room a pop makes in the same cycle
  assign log_pop = write_access && (word == WordEvlogPop) && (log_fill_q != '0);
  assign log_push = merge_regs_event.valid && ((log_fill_q != LogFillW'(LogDepth)) || log_pop);
  assign log_lost = merge_regs_event.valid && !log_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_write_ptr_q <= '0;
    end else if (log_push) begin
      log_write_ptr_q <= log_write_ptr_q + LogPtrW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_read_ptr_q <= '0;
    end else if (log_pop) begin
      log_read_ptr_q <= log_read_ptr_q + LogPtrW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_fill_q <= '0;
    end else if (log_push != log_pop) begin
      log_fill_q <= log_push ? log_fill_q + LogFillW'(1) : log_fill_q - LogFillW'(1);
    end
  end

  // Keep the rows inverted so the read select takes the flops' inverted outputs directly
  for (genvar i = 0; i < LogDepth; i++) begin : g_log_row
    logic       row_clk;
    log_entry_t entry_n_q;

    assign log_row_write[i] = log_push && (log_write_ptr_q == LogPtrW'(i));

    blm_clock_gate u_row_gate (
        .clk    (clk),
        .en     (log_row_write[i]),
        .test_en(1'b0),
        .gclk   (row_clk)
    );

    always_ff @(posedge row_clk) begin
      entry_n_q <= ~{
        merge_regs_event.code,
        merge_regs_event.dir,
        merge_regs_event.seq,
        merge_regs_event.count,
        merge_regs_event.ts
      };
    end

    assign log_row_q[i] = ~entry_n_q;
  end

  // Read an empty log as zero
  assign log_head = (log_fill_q != '0) ? log_row_q[log_read_ptr_q] : '0;

  // Count every loss of this cycle
  always_comb begin
    lost_increment = LostW'(log_lost);
    for (int unsigned s = 0; s < Sources; s++) begin
      lost_increment = lost_increment + LostW'(merge_regs_lost[s]);
    end
    for (int unsigned d = 0; d < NumDir; d++) begin
      lost_increment = lost_increment + LostW'(stat_cause_s1.event_lost[d]);
    end
  end

  blm_stat_counters #(
      .LostW(LostW)
  ) u_stat_counters (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .now                     (now),
      .align_regs_stat         (align_regs_stat),
      .crc_regs_stat           (crc_regs_stat),
      .track_regs_stat         (track_regs_stat),
      .rebuild_regs_stat       (rebuild_regs_stat),
      .match_regs_stat         (match_regs_stat),
      .frame_regs_stat         (frame_regs_stat),
      .check_regs_stat         (check_regs_stat),
      .regs_stat_lost          (lost_increment),
      .regs_stat_snapshot      (snapshot),
      .regs_stat_clear         (clear_stats),
      .regs_stat_snapshot_setup(snapshot_setup),
      .regs_stat_clear_setup   (clear_setup),
      .regs_stat_sample        (transfer_pending),
      .regs_stat_word          (word),
      .stat_regs_rdata         (stat_regs_rdata),
      .stat_regs_hit           (stat_regs_hit)
  );

  // Pack the alignment status, one byte per direction
  for (genvar d = 0; d < NumDir; d++) begin : g_status
    assign status_word[StatusDirW*d+:StatusDirW] = {
      1'b0,
      align_status_s1[d].mode.rate,
      align_status_s1[d].mode.reverse,
      align_status_s1[d].mode.width,
      align_status_s1[d].confirmed,
      align_status_s1[d].aligned
    };
  end

  // Decode reads
  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    case (word)
      WordId: read_data = IdValue;
      WordCtrl: read_data[CtrlEnable] = enable_q;
      WordAlignCfg: read_data[7:0] = uncorr_limit_q;
      WordReseedCfg: read_data[15:0] = reseed_cycles_q;
      WordStatus: read_data[NumDir*StatusDirW-1:0] = status_word;
      WordIrqStatus: read_data[IrqBits-1:0] = irq_status_q;
      WordIrqEnable: read_data[IrqBits-1:0] = irq_enable_q;
      WordEvlogStatus: read_data[LogFillW-1:0] = log_fill_q;
      WordEvlogEvent: begin
        read_data[5:0] = log_head.code;
        read_data[7] = log_head.dir;
        read_data[8+:SeqW] = log_head.seq;
        read_data[31:24] = log_head.count;
      end
      WordEvlogTsLo: read_data = log_head.ts[31:0];
      WordEvlogTsHi: read_data = log_head.ts[63:32];
      WordEvlogPop: read_data = '0;
      WordNakTimeout: read_data[TimerW-1:0] = nak_timeout_q;
      WordCplTick: read_data[TimerW-1:0] = cpl_tick_q;
      WordCheckCtrl: read_data[CheckBits-1:0] = check_ctrl_q;
      WordCreditPool: read_data = credit_pool_q[0];
      WordCreditPool + 10'd1: read_data = credit_pool_q[1];
      WordCreditPool + 10'd2: read_data = credit_pool_q[2];
      default: read_hit = stat_regs_hit;
    endcase
  end

  // Sample read data while the transfer waits, so the access phase drives a flop. The gate
  // opens during reset too, so the flops take their reset values without a reset edge.
  logic sample_clk;

  blm_clock_gate u_sample_gate (
      .clk    (clk),
      .en     (transfer_pending || !rst_n),
      .test_en(1'b0),
      .gclk   (sample_clk)
  );

  always_ff @(posedge sample_clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= '0;
      error_q  <= 1'b0;
    end else begin
      prdata_q <= pwrite ? '0 : read_data;
      error_q  <= !read_hit && !trig_block && !cap_block;
    end
  end

  // Put the response of the selected source on the bus in the access phase. At most one of
  // the selects is set, and the others' data are held at 0, so an OR does.
  assign prdata = ({32{trig_selected_q}} & trig_regs_rsp.rdata)
      | ({32{cap_selected_q}} & cap_regs_rsp.rdata) | stat_regs_rdata | prdata_q;
  assign pslverr = access && ((trig_selected_q && trig_regs_rsp.err)
      || (cap_selected_q && cap_regs_rsp.err) || error_q);

  // Hold pready low for the whole reset, including before the first clock edge of a simulation
  assign pready = ready_q && rst_n;

endmodule
