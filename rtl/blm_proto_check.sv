// Protocol checker

module blm_proto_check
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  cfg_check_t               cfg_check,
    input  ts_t                      now,
    input  frame_beat_t [NumDir-1:0] frame_check_beat,
    input  logic        [NumDir-1:0] frame_check_evict,
    input  ts_t         [NumDir-1:0] rebuild_check_mark,
    output logic        [NumDir-1:0] check_frame_take,
    output txn_slots_t  [NumDir-1:0] check_trig_txn,
    output check_stat_t [NumDir-1:0] check_regs_stat,
    output event_t      [NumDir-1:0] check_event,
    output event_t                   check_timer_event
);

  localparam int unsigned TickW = $bits(cfg_check.cpl_tick);
  localparam int unsigned TickMin = 256;
  localparam int unsigned MarkDelay = 4;
  localparam int unsigned DoubtTicks = 8;
  localparam int unsigned LateSources = 3;

  typedef logic [3:0] small_count_t;

  logic                                                flush_q;
  logic        [ TickW-1:0]                            tick_count_q;
  logic                                                tick;
  logic        [ TickW-1:0]                            tick_period;
  age_t                                                tick_mod_q;
  ts_t                                                 tick_ts_q;
  logic                                                priority_q;

  // Intake
  logic        [NumDir-1:0][ Lanes-1:0]                served;
  logic        [NumDir-1:0][ Lanes-1:0]                group_pending;
  stamp_t      [NumDir-1:0]                            group_stamp;
  logic        [NumDir-1:0][ Lanes-1:0][1:0]           group_ttype;
  tag_t        [NumDir-1:0][ Lanes-1:0]                group_tag;
  lane_hdr_t   [NumDir-1:0][ Lanes-1:0]                s1_lane;
  lane_mark_t  [NumDir-1:0]                            s1_mark;
  logic        [NumDir-1:0]                            report_room;
  logic        [NumDir-1:0]                            group_end;

  // Watermarks
  stamp_t      [NumDir-1:0][MarkDelay-1:0]             mark_q;
  stamp_t      [NumDir-1:0]                            watermark_d;
  stamp_t      [NumDir-1:0]                            watermark_q;

  // Banks of both tables
  logic        [NumDir-1:0][TagBanks-1:0]              service_reserve;
  logic        [NumDir-1:0][TagBanks-1:0]              bank_valid_d;
  logic        [NumDir-1:0][TagBanks-1:0]              bank_cpl_d;
  lane_t       [NumDir-1:0][TagBanks-1:0]              bank_lane_d;
  logic        [NumDir-1:0][TagBanks-1:0]              bank_valid_q;
  logic        [NumDir-1:0][TagBanks-1:0]              bank_cpl_q;
  lane_t       [NumDir-1:0][TagBanks-1:0]              bank_lane_q;

  // Check results
  check_result_e [NumDir-1:0][Lanes-1:0]               credit_result;
  check_result_e [NumDir-1:0][Lanes-1:0]               read_result;
  check_result_e [NumDir-1:0][Lanes-1:0]               cpl_result;
  check_result_e [NumDir-1:0][Lanes-1:0]               cpl_length_result;
  logic        [NumDir-1:0]                            gap_now;
  logic        [NumDir-1:0]                            table_clear;
  logic        [NumDir-1:0]                            read_doubt;
  logic        [NumDir-1:0][3:0]                       doubt_q;
  late_event_t [NumDir-1:0]                            credit_record_event;
  logic        [NumDir-1:0]                            credit_record_unverifiable;
  late_event_t [NumDir-1:0]                            credit_event_q;
  late_event_t [NumDir-1:0]                            record_event;
  logic        [NumDir-1:0][NumDir-1:0]                record_unverifiable;
  late_event_t [NumDir-1:0]                            timer_event;
  logic        [NumDir-1:0][RepeatW-1:0]               timer_repeat;
  logic        [NumDir-1:0][NumDir-1:0]                timer_unverifiable;
  logic        [NumDir-1:0]                            record_taken;
  logic        [NumDir-1:0]                            timer_taken;
  late_event_t [NumDir-1:0][LateSources-1:0]           late_event;
  logic        [NumDir-1:0][LateSources-1:0]           late_taken;
  logic                                                timer_turn_q;

  // Flit stage
  lane_mark_t  [NumDir-1:0]                            s2_mark_q;
  logic        [NumDir-1:0][2:0]                       s2_credit_q;
  logic        [NumDir-1:0][2:0]                       s2_reuse_q;
  logic        [NumDir-1:0][2:0]                       s2_unexpected_q;
  logic        [NumDir-1:0][3:0]                       s2_unverifiable_q;
  logic        [NumDir-1:0][2:0]                       s2_length;
  logic        [NumDir-1:0][2:0]                       s2_length_unverifiable;
  check_stat_t [NumDir-1:0]                            stat_q;

  function automatic stamp_t stamp_min(input stamp_t a, input stamp_t b);
    return stamp_lt(a, b) ? a : b;
  endfunction

  function automatic logic [2:0] count_result(input check_result_e [Lanes-1:0] result,
                                              input check_result_e match);
    logic [2:0] total;
    total = '0;
    for (int lane = 0; lane < Lanes; lane++) total = total + 3'(result[lane] == match);
    return total;
  endfunction

  // Register the flush, which reaches several thousand flops. The checker clears a cycle after
  // the rest of the block and takes nothing in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  // Count the aging tick; a period of zero stops aging. Periods below TickMin age as TickMin,
  // because the sweep must reach every read before its tick count wraps.
  assign tick_period = (cfg_check.cpl_tick < TickW'(TickMin)) ? TickW'(TickMin) : cfg_check.cpl_tick;
  assign tick = (cfg_check.cpl_tick != '0) && (tick_count_q >= tick_period - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      tick_mod_q <= '0;
      tick_ts_q <= '0;
      priority_q <= 1'b0;
    end else begin
      priority_q <= !priority_q;
      if (flush_q || tick) begin
        tick_count_q <= '0;
      end else begin
        tick_count_q <= tick_count_q + 1'b1;
      end
      if (tick && !flush_q) begin
        tick_mod_q <= tick_mod_q + 1'b1;
        tick_ts_q <= now;
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Intake and bank arbitration
  //--------------------------------------------------------------------------------------------

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_take
    blm_check_take u_take (
        .clk              (clk),
        .rst_n            (rst_n),
        .clear            (flush_q),
        .frame_check_beat (frame_check_beat[dir]),
        .frame_check_evict(frame_check_evict[dir]),
        .report_room      (report_room[dir]),
        .served           (served[dir]),
        .check_frame_take (check_frame_take[dir]),
        .group_pending    (group_pending[dir]),
        .group_ttype      (group_ttype[dir]),
        .group_tag        (group_tag[dir]),
        .group_stamp      (group_stamp[dir]),
        .group_end        (group_end[dir]),
        .s1_lane_q        (s1_lane[dir]),
        .s1_mark_q        (s1_mark[dir])
    );
  end

  // Serve each group in slot order up to the first header whose bank is taken. The service
  // accesses reserved a cycle ahead go first. The direction without priority also stays off every
  // bank that the other direction's waiting headers use, so the two groups are served apart.
  always_comb begin
    logic [NumDir-1:0][NumDir-1:0][TagBanks-1:0] claimed;
    claimed = '0;
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (group_pending[dir][lane] && group_ttype[dir][lane] == TXN_READ) begin
          claimed[dir][dir][group_tag[dir][lane][BankW-1:0]] = 1'b1;
        end
        if (group_pending[dir][lane] && group_ttype[dir][lane] == TXN_COMPLETION) begin
          claimed[dir][1-dir][group_tag[dir][lane][BankW-1:0]] = 1'b1;
        end
      end
    end
    bank_valid_d = '0;
    bank_cpl_d = '0;
    bank_lane_d = '0;
    served = '0;
    for (int dir = 0; dir < NumDir; dir++) begin
      logic [NumDir-1:0][TagBanks-1:0] used;
      logic stopped;
      used = service_reserve;
      if (dir_t'(dir) != priority_q) used = used | claimed[1-dir];
      stopped = 1'b0;
      for (int lane = 0; lane < Lanes; lane++) begin
        logic uses;
        int table_dir;
        bank_t bank;
        uses = 1'b0;
        table_dir = 0;
        bank = '0;
        if (!stopped && group_pending[dir][lane]) begin
          uses = group_ttype[dir][lane] == TXN_READ || group_ttype[dir][lane] == TXN_COMPLETION;
          table_dir = (group_ttype[dir][lane] == TXN_READ) ? dir : 1 - dir;
          bank = group_tag[dir][lane][BankW-1:0];
          if (uses && used[table_dir][bank]) begin
            stopped = 1'b1;
          end else begin
            served[dir][lane] = 1'b1;
            if (uses) begin
              used[table_dir][bank] = 1'b1;
              bank_valid_d[table_dir][bank] = 1'b1;
              bank_cpl_d[table_dir][bank] = table_dir != dir;
              bank_lane_d[table_dir][bank] = lane_t'(lane);
            end
          end
        end
      end
    end
    if (flush_q) served = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_q <= '0;
      bank_cpl_q <= '0;
      bank_lane_q <= '0;
    end else begin
      bank_valid_q <= flush_q ? '0 : bank_valid_d;
      bank_cpl_q <= bank_cpl_d;
      bank_lane_q <= bank_lane_d;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Watermarks
  //--------------------------------------------------------------------------------------------

  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      stamp_t lowest;
      lowest = mark_q[dir][MarkDelay-1];
      if (frame_check_beat[dir].valid) begin
        lowest = stamp_min(lowest, frame_check_beat[dir].ts[StampW-1:0]);
      end
      if (s1_mark[dir].valid) lowest = stamp_min(lowest, s1_mark[dir].stamp);
      if (group_pending[dir] != '0) lowest = stamp_min(lowest, group_stamp[dir]);
      watermark_d[dir] = lowest;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
      watermark_q <= '0;
    end else begin
      for (int dir = 0; dir < NumDir; dir++) begin
        mark_q[dir][0] <= rebuild_check_mark[dir][StampW-1:0];
        for (int stage = 1; stage < MarkDelay; stage++) mark_q[dir][stage] <= mark_q[dir][stage-1];
      end
      watermark_q <= watermark_d;
    end
  end

  //--------------------------------------------------------------------------------------------
  // Credits and tables
  //--------------------------------------------------------------------------------------------

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    assign gap_now[dir] = s1_mark[dir].gap || s1_mark[dir].unchecked != '0;

    // A gap or lost headers in one direction clear the table of the other direction's reads
    assign table_clear[dir] = flush_q || gap_now[1-dir];

    blm_check_credit #(
        .Dir(dir_t'(dir))
    ) u_credit (
        .clk                (clk),
        .rst_n              (rst_n),
        .clear              (flush_q),
        .lane               (s1_lane[dir]),
        .mark               (s1_mark[dir]),
        .grant_lane         (s1_lane[1-dir]),
        .grant_mark         (s1_mark[1-dir]),
        .own_watermark      (watermark_q[dir]),
        .watermark          (watermark_q[1-dir]),
        .lower_set          (gap_now[dir]),
        .forget             (gap_now[1-dir]),
        .event_free         (!credit_event_q[dir].valid),
        .lane_result        (credit_result[dir]),
        .record_event       (credit_record_event[dir]),
        .record_unverifiable(credit_record_unverifiable[dir])
    );

    blm_check_tags #(
        .Dir(dir_t'(dir))
    ) u_tags (
        .clk                (clk),
        .rst_n              (rst_n),
        .clear              (table_clear[dir]),
        .tag_en             (cfg_check.tag_en),
        .doubt              (doubt_q[dir] != '0),
        .tick_count         (tick_mod_q),
        .tick_stamp         (tick_ts_q[StampW-1:0]),
        .read_lane          (s1_lane[dir]),
        .read_mark          (s1_mark[dir]),
        .cpl_lane           (s1_lane[1-dir]),
        .cpl_mark           (s1_mark[1-dir]),
        .bank_valid         (bank_valid_q[dir]),
        .bank_cpl           (bank_cpl_q[dir]),
        .bank_lane          (bank_lane_q[dir]),
        .read_watermark     (watermark_q[dir]),
        .read_watermark_next(watermark_d[dir]),
        .cpl_watermark      (watermark_q[1-dir]),
        .record_taken       (record_taken[dir]),
        .timer_taken        (timer_taken[dir]),
        .service_reserve    (service_reserve[dir]),
        .read_result        (read_result[dir]),
        .cpl_result         (cpl_result[dir]),
        .cpl_length_result  (cpl_length_result[dir]),
        .read_doubt         (read_doubt[dir]),
        .record_event       (record_event[dir]),
        .record_unverifiable(record_unverifiable[dir]),
        .timer_event        (timer_event[dir]),
        .timer_repeat       (timer_repeat[dir]),
        .timer_unverifiable (timer_unverifiable[dir])
    );

    // Keep a table in doubt for eight ticks after its last cause
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        doubt_q[dir] <= '0;
      end else if (flush_q || gap_now[0] || gap_now[1] || read_doubt[dir]) begin
        doubt_q[dir] <= 4'(DoubtTicks);
      end else if (tick && doubt_q[dir] != '0) begin
        doubt_q[dir] <= doubt_q[dir] - 1'b1;
      end
    end

    // Hold a decided credit record until its port takes it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_event_q[dir] <= '0;
      end else if (flush_q) begin
        credit_event_q[dir] <= '0;
      end else if (credit_record_event[dir].valid && cfg_check.credit_en) begin
        credit_event_q[dir] <= credit_record_event[dir];
      end else if (late_taken[dir][0]) begin
        credit_event_q[dir] <= '0;
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Flit stage and reports
  //--------------------------------------------------------------------------------------------

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_report
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s2_mark_q[dir] <= '0;
        s2_credit_q[dir] <= '0;
        s2_reuse_q[dir] <= '0;
        s2_unexpected_q[dir] <= '0;
        s2_unverifiable_q[dir] <= '0;
      end else begin
        s2_mark_q[dir] <= flush_q ? '0 : s1_mark[dir];
        s2_credit_q[dir] <= cfg_check.credit_en ? count_result(credit_result[dir], CHECK_FAIL) : '0;
        s2_reuse_q[dir] <= count_result(read_result[dir], CHECK_FAIL);
        s2_unexpected_q[dir] <= count_result(cpl_result[1-dir], CHECK_FAIL);
        s2_unverifiable_q[dir] <=
            (cfg_check.credit_en ? 4'(count_result(credit_result[dir], CHECK_UNVERIFIABLE)) : '0) +
            4'(count_result(read_result[dir], CHECK_UNVERIFIABLE)) +
            4'(count_result(cpl_result[1-dir], CHECK_UNVERIFIABLE));
      end
    end

    assign s2_length[dir] = count_result(cpl_length_result[1-dir], CHECK_FAIL);
    assign s2_length_unverifiable[dir] = count_result(cpl_length_result[1-dir], CHECK_UNVERIFIABLE);

    // Late events of this direction: its credit records, then the records of both tables
    assign late_event[dir][0] = credit_event_q[dir];
    assign late_event[dir][1] = (record_event[dir].valid && record_event[dir].dir == dir_t'(dir)) ?
        record_event[dir] : '0;
    assign late_event[dir][2] = (record_event[1-dir].valid && record_event[1-dir].dir == dir_t'(dir)) ?
        record_event[1-dir] : '0;

    blm_check_report #(
        .Dir    (dir_t'(dir)),
        .Sources(LateSources)
    ) u_report (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (flush_q),
        .now           (now),
        .flit_end      (s2_mark_q[dir].flit_end),
        .flit_seq      (s2_mark_q[dir].seq),
        .flit_stamp    (s2_mark_q[dir].stamp),
        .add_unchecked (s2_mark_q[dir].unchecked),
        .add_credit    (s2_credit_q[dir]),
        .add_reuse     (s2_reuse_q[dir]),
        .add_unexpected(s2_unexpected_q[dir]),
        .add_length    (s2_length[dir]),
        .ends_in_flight(2'(s1_mark[dir].flit_end) + 2'(s2_mark_q[dir].flit_end) +
                        2'(group_end[dir])),
        .late_event    (late_event[dir]),
        .late_taken    (late_taken[dir]),
        .room          (report_room[dir]),
        .check_event   (check_event[dir])
    );
  end

  // A table's record event is taken by the port of its direction
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_taken
    assign record_taken[dir] = record_event[dir].dir == dir_t'(dir) ? late_taken[dir][1] :
        late_taken[1-dir][2];
  end

  // Timer events of the two tables take turns
  always_comb begin
    timer_taken = '0;
    if (timer_event[timer_turn_q].valid) begin
      timer_taken[timer_turn_q] = 1'b1;
    end else if (timer_event[!timer_turn_q].valid) begin
      timer_taken[!timer_turn_q] = 1'b1;
    end
    if (flush_q) timer_taken = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_turn_q <= 1'b0;
    end else if (timer_taken != '0) begin
      timer_turn_q <= !timer_taken[1];
    end
  end

  always_comb begin
    check_timer_event = '0;
    for (int dir = 0; dir < NumDir; dir++) begin
      if (timer_taken[dir]) begin
        check_timer_event = '{valid: 1'b1, code: timer_event[dir].code, dir: timer_event[dir].dir,
                              seq: seq_t'(timer_event[dir].seq), count: 8'(timer_repeat[dir]),
                              ts: stamp_to_ts(timer_event[dir].stamp, now)};
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Trigger and statistics
  //--------------------------------------------------------------------------------------------

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_trig
    always_comb begin
      for (int lane = 0; lane < Lanes; lane++) begin
        check_trig_txn[dir].valid[lane] = s1_lane[dir][lane].valid && !flush_q;
        check_trig_txn[dir].hdr[lane] = s1_lane[dir][lane].hdr;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      for (int dir = 0; dir < NumDir; dir++) begin
        logic [5:0] unverifiable;
        logic [3:0] late_reuse;
        logic [3:0] late_unexpected;
        logic [3:0] late_length;
        late_reuse = '0;
        late_unexpected = '0;
        late_length = '0;
        for (int source = 1; source < LateSources; source++) begin
          if (late_taken[dir][source]) begin
            late_reuse = late_reuse + 4'(late_event[dir][source].code == EV_TAG_REUSE);
            late_unexpected = late_unexpected +
                4'(late_event[dir][source].code == EV_UNEXPECTED_COMPLETION);
            late_length = late_length + 4'(late_event[dir][source].code == EV_LENGTH_ERROR);
          end
        end
        if (check_timer_event.valid && check_timer_event.dir == dir_t'(dir)) begin
          if (check_timer_event.code == EV_UNEXPECTED_COMPLETION) begin
            late_unexpected = late_unexpected + 4'(check_timer_event.count);
          end
          late_length = late_length + 4'(check_timer_event.code == EV_LENGTH_ERROR);
        end
        unverifiable = 6'(s2_unverifiable_q[dir]) + 6'(s2_length_unverifiable[dir]) +
            6'(record_unverifiable[0][dir]) + 6'(record_unverifiable[1][dir]) +
            6'(timer_unverifiable[0][dir]) + 6'(timer_unverifiable[1][dir]) +
            6'(credit_record_unverifiable[dir] && cfg_check.credit_en);
        stat_q[dir].unchecked <= s2_mark_q[dir].unchecked;
        stat_q[dir].credit_overflow <= 4'(s2_credit_q[dir]) + 4'(late_taken[dir][0]);
        stat_q[dir].tag_reuse <= 4'(s2_reuse_q[dir]) + late_reuse;
        stat_q[dir].unexpected <= 4'(s2_unexpected_q[dir]) + late_unexpected;
        stat_q[dir].length_error <= 4'(s2_length[dir]) + late_length;
        stat_q[dir].timeout <= check_timer_event.valid && check_timer_event.dir == dir_t'(dir) &&
            check_timer_event.code == EV_COMPLETION_TIMEOUT;
        stat_q[dir].unverifiable <= (unverifiable > 6'd15) ? 4'd15 : unverifiable[3:0];
      end
    end
  end

  assign check_regs_stat = stat_q;

endmodule
