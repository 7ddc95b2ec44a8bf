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
    input  ts_t         [NumDir-1:0] rebuild_check_mark,
    output logic        [NumDir-1:0] check_rebuild_pause,
    output txn_slots_t  [NumDir-1:0] check_trig_txn,
    output check_stat_t [NumDir-1:0] check_regs_stat,
    output event_t      [NumDir-1:0] check_event,
    output event_t                   check_timer_event
);

  localparam int unsigned TickW = $bits(cfg_check.cpl_tick);
  localparam int unsigned TickMin = 256;

  typedef logic [3:0] small_count_t;

  // Longest wait for a parked tag check of the other direction, in cycles
  localparam int unsigned HoldLimit = 48;
  localparam int unsigned HoldW = $clog2(HoldLimit + 1);

  // Longest wait of a presentation for its apparent tag failures to become decidable
  localparam int unsigned WaitLimit = 16;
  localparam int unsigned WaitW = $clog2(WaitLimit + 1);

  // Credit checks may take only the first of the two parking places
  localparam int unsigned CreditParkLimit = 1;

  // Per-direction queue outputs
  batch_t                                    batch                    [NumDir];
  flit_time_t    [NumDir-1:0][FlitSlots-1:0] flit_time;
  seq_t          [NumDir-1:0][FlitSlots-1:0] flit_seq;
  count_t        [NumDir-1:0][FlitSlots-1:0] flit_overrun;
  flit_end_t     [NumDir-1:0]                flit_end;
  stamp_t        [NumDir-1:0]                watermark;
  stamp_t        [NumDir-1:0]                watermark_q;
  logic          [NumDir-1:0][          4:0] unchecked;
  logic          [NumDir-1:0]                batch_take;
  logic          [NumDir-1:0]                flit_free;

  // Check stage
  batch_t        [NumDir-1:0]                s1_batch_q;
  batch_t        [NumDir-1:0]                s1_active;
  logic          [NumDir-1:0][    Lanes-1:0] lane_served;
  logic          [NumDir-1:0]                s1_done;
  flit_time_t    [NumDir-1:0]                s1_arrival;
  seq_t          [NumDir-1:0]                s1_seq;
  logic          [NumDir-1:0]                decidable;

  // Credit and tag results
  check_result_e [NumDir-1:0][    Lanes-1:0] credit_result;
  credit_class_e [NumDir-1:0]                credit_class;
  credit_t       [NumDir-1:0]                credit_used;
  logic          [NumDir-1:0]                credit_lower;
  check_result_e [NumDir-1:0]                credit_park_result;
  count_t        [NumDir-1:0]                credit_tentative;
  count_t        [NumDir-1:0]                credit_tentative_fail;
  check_result_e [NumDir-1:0][    Lanes-1:0] tag_result;
  check_result_e [NumDir-1:0]                tag_park_result;
  logic          [NumDir-1:0][          2:0] length_fail;
  logic          [NumDir-1:0][          2:0] length_doubt;
  logic          [NumDir-1:0]                park_length_valid;
  logic          [NumDir-1:0]                park_length_fail;
  logic          [NumDir-1:0]                park_length_doubt;
  logic          [NumDir-1:0]                timeout_doubt;
  logic          [NumDir-1:0]                read_doubt;
  logic          [NumDir-1:0]                completion_doubt;
  logic          [NumDir-1:0]                table_doubt;
  logic          [NumDir-1:0]                timeout_stat;
  event_t                                    timer_event;

  // Parked checks
  logic          [NumDir-1:0]                park_push;
  logic          [NumDir-1:0][    Lanes-1:0] park_taken;
  park_entry_t   [NumDir-1:0]                park_push_entry;
  logic          [NumDir-1:0]                park_full;
  logic          [NumDir-1:0]                park_decide;
  park_entry_t   [NumDir-1:0]                park_head;
  logic          [NumDir-1:0][ParkDepth-1:0] park_valid;
  stamp_t        [NumDir-1:0][ParkDepth-1:0] park_stamp;
  logic          [NumDir-1:0][ParkDepth-1:0] park_known;
  logic          [NumDir-1:0][ParkDepth-1:0] park_tag_check;
  logic          [NumDir-1:0]                later_wait;
  logic          [NumDir-1:0]                later_hold;
  logic          [NumDir-1:0][    WaitW-1:0] wait_count_q;
  logic          [NumDir-1:0]                wait_done;
  logic          [NumDir-1:0][    HoldW-1:0] hold_count_q;
  logic          [NumDir-1:0]                park_ready;
  logic          [NumDir-1:0]                park_head_valid;
  logic          [NumDir-1:0]                park_head_ready;
  logic          [NumDir-1:0]                park_clash;
  logic          [NumDir-1:0]                park_wait_q;
  seq_t          [NumDir-1:0]                park_wait_seq_q;
  stamp_t        [NumDir-1:0]                park_wait_stamp_q;
  logic          [NumDir-1:0]                park_length_q;
  seq_t          [NumDir-1:0]                park_length_seq_q;
  stamp_t        [NumDir-1:0]                park_length_stamp_q;
  logic          [NumDir-1:0]                park_event_valid;
  event_code_e   [NumDir-1:0]                park_event_code;
  seq_t          [NumDir-1:0]                park_event_seq;
  stamp_t        [NumDir-1:0]                park_event_stamp;
  check_result_e [NumDir-1:0]                park_result;

  // Lane outcomes
  small_count_t  [NumDir-1:0]                s1_tentative_fail;
  logic          [NumDir-1:0][    Lanes-1:0] s1_credit_lanes;
  logic          [NumDir-1:0][    Lanes-1:0] s1_reuse_lanes;
  logic          [NumDir-1:0][    Lanes-1:0] s1_unexpected_lanes;
  logic          [NumDir-1:0][    Lanes-1:0] s2_credit_unverifiable_q;
  logic          [NumDir-1:0][    Lanes-1:0] s2_tag_unverifiable_q;
  count_t        [NumDir-1:0]                s2_tentative_q;
  small_count_t  [NumDir-1:0]                s2_unverifiable;
  logic          [NumDir-1:0][    Lanes-1:0] lane_unverifiable;
  logic          [NumDir-1:0][    Lanes-1:0] lane_tag_unverifiable;

  // Flit record stage
  logic          [NumDir-1:0]                s2_valid_q;
  logic          [NumDir-1:0]                s2_last_q;
  seq_t          [NumDir-1:0]                s2_seq_q;
  stamp_t        [NumDir-1:0]                s2_stamp_q;
  count_t        [NumDir-1:0]                s2_overrun_q;
  small_count_t  [NumDir-1:0]                s2_tentative_fail_q;
  logic          [NumDir-1:0][    Lanes-1:0] s2_credit_lanes_q;
  logic          [NumDir-1:0][    Lanes-1:0] s2_reuse_lanes_q;
  logic          [NumDir-1:0][    Lanes-1:0] s2_unexpected_lanes_q;
  small_count_t  [NumDir-1:0]                s2_credit_fail;
  small_count_t  [NumDir-1:0]                s2_reuse_fail;
  small_count_t  [NumDir-1:0]                s2_unexpected_fail;
  logic          [NumDir-1:0]                s3_valid_q;
  logic          [NumDir-1:0]                s3_last_q;
  seq_t          [NumDir-1:0]                s3_seq_q;
  stamp_t        [NumDir-1:0]                s3_stamp_q;
  count_t        [NumDir-1:0]                s3_overrun_q;
  small_count_t  [NumDir-1:0]                s3_credit_fail_q;
  small_count_t  [NumDir-1:0]                s3_reuse_fail_q;
  small_count_t  [NumDir-1:0]                s3_unexpected_fail_q;
  small_count_t  [NumDir-1:0]                s3_unverifiable_q;
  small_count_t  [NumDir-1:0]                s3_length_fail;
  logic          [NumDir-1:0]                summary_busy;

  // Aging tick
  logic          [ TickW-1:0]                tick_count_q;
  logic                                      tick;
  logic          [ TickW-1:0]                tick_period;
  ts_t                                       tick_ts_q;

  check_stat_t   [NumDir-1:0]                stat_q;
  event_t        [NumDir-1:0]                report_event;
  logic                                      flush_q;

  function automatic small_count_t saturate_count(input logic [4:0] total);
    return (total > 5'd15) ? 4'd15 : total[3:0];
  endfunction

  // Register the flush, which reaches several thousand flops. The checker clears a cycle after
  // the rest of the block and keeps its outputs quiet in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  // Count the aging tick; a period of zero stops aging. Periods below TickMin age as TickMin,
  // because the tables' sweep must reach every read within four ticks.
  assign tick_period = (cfg_check.cpl_tick < TickW'(TickMin)) ? TickW'(TickMin) : cfg_check.cpl_tick;
  assign tick = (cfg_check.cpl_tick != '0) && (tick_count_q >= tick_period - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      tick_ts_q <= '0;
    end else if (flush_q || tick) begin
      tick_count_q <= '0;
      if (tick) begin
        tick_ts_q <= now;
      end
    end else begin
      tick_count_q <= tick_count_q + 1'b1;
    end
  end

  // A parked read and a parked completion of the other direction may need the same data bank of
  // one table; direction 0 decides first
  assign park_clash[0] = 1'b0;
  assign park_clash[1] = park_decide[0] && park_head[0].kind != PARK_CREDIT &&
      park_head[1].kind != PARK_CREDIT && park_head[0].kind != park_head[1].kind &&
      park_head[0].tag[1:0] == park_head[1].tag[1:0];

  // A tag check that could not be parked puts its table in doubt
  assign table_doubt[0] = read_doubt[0] || completion_doubt[1];
  assign table_doubt[1] = read_doubt[1] || completion_doubt[0];

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    // Queue the framed headers
    blm_check_queue u_queue (
        .clk               (clk),
        .rst_n             (rst_n),
        .flush             (flush_q),
        .frame_check_beat  (frame_check_beat[dir]),
        .rebuild_check_mark(rebuild_check_mark[dir]),
        .batch_take        (batch_take[dir]),
        .flit_free         (flit_free[dir]),
        .batch             (batch[dir]),
        .flit_time         (flit_time[dir]),
        .flit_seq          (flit_seq[dir]),
        .flit_overrun      (flit_overrun[dir]),
        .flit_end          (flit_end[dir]),
        .watermark         (watermark[dir]),
        .pause             (check_rebuild_pause[dir]),
        .unchecked         (unchecked[dir])
    );

    // Headers whose bank port is taken wait a cycle, and take their place at the front
    assign s1_done[dir] = !(|(s1_batch_q[dir].hdr_valid & ~lane_served[dir]));

    always_comb begin
      s1_active[dir] = s1_batch_q[dir];
      s1_active[dir].hdr_valid = s1_batch_q[dir].hdr_valid & lane_served[dir];
      s1_active[dir].last = s1_batch_q[dir].last && s1_done[dir];
    end

    // Hold back headers that arrived after a parked tag check of the other direction until it
    // is decided. Otherwise a completion or read that came later changes the table the parked
    // check is decided on. The stamp of a flit whose last beat is still to come is a lower
    // bound, which is enough to tell that it came later. Every flit slot is compared, so the
    // queue head only selects a result.
    always_comb begin
      logic [FlitSlots-1:0] slot_later;
      for (int slot = 0; slot < FlitSlots; slot++) begin
        slot_later[slot] = 1'b0;
        for (int index = 0; index < ParkDepth; index++) begin
          if (park_valid[1-dir][index] && park_tag_check[1-dir][index] &&
              park_known[1-dir][index] && stamp_lt(
                  park_stamp[1-dir][index], flit_time[dir][slot].stamp
              )) begin
            slot_later[slot] = 1'b1;
          end
        end
      end
      later_wait[dir] = slot_later[batch[dir].slot];
    end

    // Give up the hold after HoldLimit cycles. A replayed flit behind the held one, or a
    // rebuilder mark that stops during a hold, could otherwise keep the parked check from being
    // decided at all.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_count_q[dir] <= '0;
      end else if (flush_q || !later_wait[dir]) begin
        hold_count_q[dir] <= '0;
      end else if (hold_count_q[dir] != HoldW'(HoldLimit)) begin
        hold_count_q[dir] <= hold_count_q[dir] + 1'b1;
      end
    end

    // Never hold into a nearly full queue, so holding cannot cause an overrun or a pause
    assign later_hold[dir] = batch[dir].valid && later_wait[dir] && !check_rebuild_pause[dir] &&
        hold_count_q[dir] != HoldW'(HoldLimit);

    // Take a flit's last headers only once the previous flit's events are out
    assign batch_take[dir] = batch[dir].valid && !later_hold[dir] &&
        (!s1_batch_q[dir].valid || s1_done[dir]) &&
        !(batch[dir].last && (summary_busy[dir] || (s1_batch_q[dir].valid && s1_batch_q[dir].last) ||
          (s2_valid_q[dir] && s2_last_q[dir]) || (s3_valid_q[dir] && s3_last_q[dir])));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s1_batch_q[dir] <= '0;
      end else if (flush_q) begin
        s1_batch_q[dir] <= '0;
      end else if (batch_take[dir]) begin
        s1_batch_q[dir] <= batch[dir];
      end else if (s1_batch_q[dir].valid && !s1_done[dir]) begin
        s1_batch_q[dir].gap <= 1'b0;
        s1_batch_q[dir].hdr_valid <= s1_batch_q[dir].hdr_valid & ~lane_served[dir];
      end else begin
        s1_batch_q[dir] <= '0;
      end
    end

    assign flit_free[dir] = s1_active[dir].valid && s1_active[dir].last;

    // Count how long a presentation waits, and give up waiting after WaitLimit cycles. Its
    // further apparent failures are then unverifiable and put their table in doubt.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_count_q[dir] <= '0;
      end else if (flush_q || !s1_batch_q[dir].valid || s1_done[dir]) begin
        wait_count_q[dir] <= '0;
      end else if (!wait_done[dir]) begin
        wait_count_q[dir] <= wait_count_q[dir] + 1'b1;
      end
    end

    assign wait_done[dir] = !cfg_check.tag_en || wait_count_q[dir] == WaitW'(WaitLimit);

    assign s1_arrival[dir] = flit_time[dir][s1_batch_q[dir].slot];
    assign s1_seq[dir] = flit_seq[dir][s1_batch_q[dir].slot];

    // Register the watermark for the checks decided at once. A watermark a cycle old is still a
    // lower bound, and the register keeps the other direction's queue off the check path. Parked
    // checks use the current watermark.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        watermark_q[dir] <= '0;
      end else begin
        watermark_q[dir] <= watermark[dir];
      end
    end

    // A check that depends on the other direction is decided once that direction has checked
    // everything older and holds no older parked check
    always_comb begin
      logic older_parked;
      older_parked = 1'b0;
      for (int index = 0; index < ParkDepth; index++) begin
        if (park_valid[1-dir][index] && stamp_lt(
                park_stamp[1-dir][index], s1_arrival[dir].stamp
            )) begin
          older_parked = 1'b1;
        end
      end
      decidable[dir] = s1_batch_q[dir].valid && s1_arrival[dir].known &&
          stamp_le(s1_arrival[dir].stamp, watermark_q[1-dir]) && !older_parked;
    end

    blm_check_credit u_credit (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .flush                 (flush_q),
        .batch                 (s1_batch_q[dir]),
        .lane_served           (lane_served[dir]),
        .arrival               (s1_arrival[dir]),
        .decidable             (decidable[dir]),
        .update_batch          (s1_active[1-dir]),
        .update_arrival        (s1_arrival[1-dir]),
        .update_end            (flit_end[1-dir]),
        .park_head             (park_head[dir]),
        .lane_result           (credit_result[dir]),
        .park_class            (credit_class[dir]),
        .park_used             (credit_used[dir]),
        .lane_lower            (credit_lower[dir]),
        .park_result           (credit_park_result[dir]),
        .tentative_unverifiable(credit_tentative[dir]),
        .tentative_fail        (credit_tentative_fail[dir])
    );

    // Park the first tag check of the batch that must wait, or else its first credit check
    // while no check is parked; the others are unverifiable. Tag checks go first
    // because a tag check left unverifiable can leave a stale entry in its table, and a credit
    // check cannot.
    always_comb begin
      int tag_lane;
      int credit_lane;
      logic [31:0] word;
      park_push[dir] = 1'b0;
      park_push_entry[dir] = '0;
      park_taken[dir] = '0;

      // Tentative credit passes that fail once the flit's time is known count with this batch
      s1_tentative_fail[dir] = (!cfg_check.credit_en) ? '0 :
          (credit_tentative_fail[dir] > 8'd7) ? 4'd7 : credit_tentative_fail[dir][3:0];
      s1_credit_lanes[dir] = '0;
      s1_reuse_lanes[dir] = '0;
      s1_unexpected_lanes[dir] = '0;
      lane_unverifiable[dir] = '0;
      lane_tag_unverifiable[dir] = '0;
      read_doubt[dir] = 1'b0;
      completion_doubt[dir] = 1'b0;
      tag_lane = Lanes;
      credit_lane = Lanes;
      for (int lane = Lanes - 1; lane >= 0; lane--) begin
        if (cfg_check.tag_en && tag_result[dir][lane] == CHECK_PARK) begin
          tag_lane = lane;
        end
        if (cfg_check.credit_en && credit_result[dir][lane] == CHECK_PARK) begin
          credit_lane = lane;
        end
      end
      word = s1_active[dir].hdr[tag_lane[2:0]];
      if (tag_lane < Lanes && !park_full[dir]) begin
        park_push[dir] = 1'b1;
        park_taken[dir][tag_lane] = 1'b1;
        park_push_entry[dir] = '{
            kind: (word[31:30] == TXN_READ) ? PARK_READ : PARK_COMPLETION,
            credit_class: CLASS_POSTED,
            used: '0,
            lower: 1'b0,
            tag: word[23:16],
            data: '{
                len_m1: word[29:24],
                requester: fold_requester(word[15:0]),
                seq: WireSeqW'(s1_seq[dir])
            },
            seq: s1_seq[dir],
            slot: s1_batch_q[dir].slot,
            arrival: s1_arrival[dir]
        };
      end else if (credit_lane < Lanes && $countones(park_valid[dir]) < CreditParkLimit) begin
        park_push[dir] = 1'b1;
        park_push_entry[dir] = '{
            kind: PARK_CREDIT,
            credit_class: credit_class[dir],
            used: credit_used[dir],
            lower: credit_lower[dir],
            tag: '0,
            data: '0,
            seq: s1_seq[dir],
            slot: s1_batch_q[dir].slot,
            arrival: s1_arrival[dir]
        };
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [1:0] ttype;
        check_result_e credit_check;
        check_result_e tag_check;
        logic credit_parked;
        ttype = s1_active[dir].hdr[lane][31:30];
        credit_check = cfg_check.credit_en ? credit_result[dir][lane] : CHECK_PASS;
        tag_check = cfg_check.tag_en ? tag_result[dir][lane] : CHECK_PASS;
        credit_parked = park_push[dir] && !park_taken[dir][lane] && credit_lane == lane &&
            park_push_entry[dir].kind == PARK_CREDIT;
        if (credit_check == CHECK_FAIL) begin
          s1_credit_lanes[dir][lane] = 1'b1;
        end
        if (tag_check == CHECK_FAIL) begin
          if (ttype == TXN_READ) begin
            s1_reuse_lanes[dir][lane] = 1'b1;
          end else begin
            s1_unexpected_lanes[dir][lane] = 1'b1;
          end
        end
        lane_unverifiable[dir][lane] = credit_check == CHECK_UNVERIFIABLE ||
            (credit_check == CHECK_PARK && !credit_parked);
        lane_tag_unverifiable[dir][lane] = tag_check == CHECK_UNVERIFIABLE ||
            (tag_check == CHECK_PARK && !park_taken[dir][lane]);
        if (tag_check == CHECK_PARK && !park_taken[dir][lane]) begin
          if (ttype == TXN_READ) begin
            read_doubt[dir] = 1'b1;
          end else begin
            completion_doubt[dir] = 1'b1;
          end
        end
      end
    end

    // Register which checks were unverifiable, and count them in the next stage, up to the
    // width of the statistics field
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s2_credit_unverifiable_q[dir] <= '0;
        s2_tag_unverifiable_q[dir] <= '0;
        s2_tentative_q[dir] <= '0;
      end else if (flush_q) begin
        s2_credit_unverifiable_q[dir] <= '0;
        s2_tag_unverifiable_q[dir] <= '0;
        s2_tentative_q[dir] <= '0;
      end else begin
        s2_credit_unverifiable_q[dir] <= lane_unverifiable[dir];
        s2_tag_unverifiable_q[dir] <= lane_tag_unverifiable[dir];
        s2_tentative_q[dir] <= cfg_check.credit_en ? credit_tentative[dir] : '0;
      end
    end

    always_comb begin
      logic [CountW:0] total;
      total = (CountW + 1)'(s2_tentative_q[dir]);
      for (int lane = 0; lane < Lanes; lane++) begin
        total += (CountW + 1)'(s2_credit_unverifiable_q[dir][lane]) +
            (CountW + 1)'(s2_tag_unverifiable_q[dir][lane]);
      end
      s2_unverifiable[dir] = (total > (CountW + 1)'(15)) ? 4'd15 : total[3:0];
    end

    blm_check_park u_park (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush_q),
        .push(park_push[dir]),
        .push_entry(park_push_entry[dir]),
        .own_end(flit_end[dir]),
        .other_watermark(watermark[1-dir]),
        .other_head_valid(park_head_valid[1-dir]),
        .other_head_stamp(park_head[1-dir].arrival.stamp),
        .decide_ready   (park_ready[dir] && !park_clash[dir]),
        .full(park_full[dir]),
        .decide(park_decide[dir]),
        .head(park_head[dir]),
        .entry_valid(park_valid[dir]),
        .entry_stamp(park_stamp[dir]),
        .entry_known(park_known[dir]),
        .entry_tag_check(park_tag_check[dir]),
        .head_valid(park_head_valid[dir]),
        .head_ready(park_head_ready[dir])
    );

    // Report a decided parked check, or wait a cycle for its length comparison
    always_comb begin
      logic enabled;
      park_result[dir] = (park_head[dir].kind == PARK_CREDIT) ?
          credit_park_result[dir] : tag_park_result[dir];
      enabled = (park_head[dir].kind == PARK_CREDIT) ? cfg_check.credit_en : cfg_check.tag_en;
      park_event_valid[dir] = 1'b0;
      park_event_code[dir] = EV_NONE;
      park_event_seq[dir] = park_head[dir].seq;
      park_event_stamp[dir] = park_head[dir].arrival.stamp;
      if (park_decide[dir] && enabled && park_result[dir] == CHECK_FAIL) begin
        park_event_valid[dir] = 1'b1;
        unique case (park_head[dir].kind)
          PARK_CREDIT: park_event_code[dir] = EV_CREDIT_OVERFLOW;
          PARK_READ: park_event_code[dir] = EV_TAG_REUSE;
          default: park_event_code[dir] = EV_UNEXPECTED_COMPLETION;
        endcase
      end
    end

    // Follow a parked completion that found its read until its data comes back
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        park_wait_q[dir] <= 1'b0;
        park_wait_seq_q[dir] <= '0;
        park_wait_stamp_q[dir] <= '0;
        park_length_q[dir] <= 1'b0;
        park_length_seq_q[dir] <= '0;
        park_length_stamp_q[dir] <= '0;
      end else if (flush_q) begin
        park_wait_q[dir]   <= 1'b0;
        park_length_q[dir] <= 1'b0;
      end else begin
        park_wait_q[dir] <= park_decide[dir] && park_head[dir].kind == PARK_COMPLETION &&
            park_result[dir] == CHECK_PASS;
        park_wait_seq_q[dir] <= park_head[dir].seq;
        park_wait_stamp_q[dir] <= park_head[dir].arrival.stamp;
        park_length_q[dir] <= park_wait_q[dir];
        park_length_seq_q[dir] <= park_wait_seq_q[dir];
        park_length_stamp_q[dir] <= park_wait_stamp_q[dir];
      end
    end

    // Carry the batch's counts to the flit record stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s2_valid_q[dir] <= 1'b0;
        s2_last_q[dir] <= 1'b0;
        s2_seq_q[dir] <= '0;
        s2_stamp_q[dir] <= '0;
        s2_overrun_q[dir] <= '0;
        s2_tentative_fail_q[dir] <= '0;
        s2_credit_lanes_q[dir] <= '0;
        s2_reuse_lanes_q[dir] <= '0;
        s2_unexpected_lanes_q[dir] <= '0;
      end else if (flush_q) begin
        s2_valid_q[dir] <= 1'b0;
        s2_last_q[dir]  <= 1'b0;
      end else begin
        s2_valid_q[dir] <= s1_batch_q[dir].valid;
        s2_last_q[dir] <= s1_active[dir].valid && s1_active[dir].last;
        s2_seq_q[dir] <= s1_seq[dir];
        s2_stamp_q[dir] <= s1_arrival[dir].stamp;
        s2_overrun_q[dir] <= flit_overrun[dir][s1_batch_q[dir].slot];
        s2_tentative_fail_q[dir] <= s1_tentative_fail[dir];
        s2_credit_lanes_q[dir] <= s1_credit_lanes[dir];
        s2_reuse_lanes_q[dir] <= s1_reuse_lanes[dir];
        s2_unexpected_lanes_q[dir] <= s1_unexpected_lanes[dir];
      end
    end

    // Count the violations of the batch
    always_comb begin
      s2_credit_fail[dir] = s2_tentative_fail_q[dir];
      s2_reuse_fail[dir] = '0;
      s2_unexpected_fail[dir] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        s2_credit_fail[dir] += small_count_t'(s2_credit_lanes_q[dir][lane]);
        s2_reuse_fail[dir] += small_count_t'(s2_reuse_lanes_q[dir][lane]);
        s2_unexpected_fail[dir] += small_count_t'(s2_unexpected_lanes_q[dir][lane]);
      end
    end

    // Wait a second cycle for the data banks, which answer two cycles after the check
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s3_valid_q[dir] <= 1'b0;
        s3_last_q[dir] <= 1'b0;
        s3_seq_q[dir] <= '0;
        s3_stamp_q[dir] <= '0;
        s3_overrun_q[dir] <= '0;
        s3_credit_fail_q[dir] <= '0;
        s3_reuse_fail_q[dir] <= '0;
        s3_unexpected_fail_q[dir] <= '0;
        s3_unverifiable_q[dir] <= '0;
      end else if (flush_q) begin
        s3_valid_q[dir] <= 1'b0;
        s3_last_q[dir]  <= 1'b0;
      end else begin
        s3_valid_q[dir] <= s2_valid_q[dir];
        s3_last_q[dir] <= s2_last_q[dir];
        s3_seq_q[dir] <= s2_seq_q[dir];
        s3_stamp_q[dir] <= s2_stamp_q[dir];
        s3_overrun_q[dir] <= s2_overrun_q[dir];
        s3_credit_fail_q[dir] <= s2_credit_fail[dir];
        s3_reuse_fail_q[dir] <= s2_reuse_fail[dir];
        s3_unexpected_fail_q[dir] <= s2_unexpected_fail[dir];
        s3_unverifiable_q[dir] <= s2_unverifiable[dir];
      end
    end

    assign s3_length_fail[dir] = cfg_check.tag_en ? small_count_t'(length_fail[dir]) : '0;

    blm_check_report #(
        .Dir(dir_t'(dir))
    ) u_report (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush_q),
        .now(now),
        .flit_done(s3_valid_q[dir] && s3_last_q[dir]),
        .flit_seq(s3_seq_q[dir]),
        .flit_stamp(s3_stamp_q[dir]),
        .flit_overrun(s3_overrun_q[dir]),
        .credit_fail(s3_credit_fail_q[dir]),
        .reuse_fail(s3_reuse_fail_q[dir]),
        .unexpected_fail(s3_unexpected_fail_q[dir]),
        .length_fail(s3_length_fail[dir]),
        .park_event_valid(park_event_valid[dir]),
        .park_event_code(park_event_code[dir]),
        .park_event_seq(park_event_seq[dir]),
        .park_event_stamp(park_event_stamp[dir]),
        .length_event_valid(park_length_q[dir] && cfg_check.tag_en && park_length_valid[dir] &&
                            park_length_fail[dir]),
        .length_event_seq(park_length_seq_q[dir]),
        .length_event_stamp(park_length_stamp_q[dir]),
        .length_pending(2'(park_wait_q[dir]) + 2'(park_length_q[dir])),
        .summary_busy(summary_busy[dir]),
        .park_ready(park_ready[dir]),
        .check_event(report_event[dir])
    );

    always_comb begin
      check_event[dir] = report_event[dir];
      check_event[dir].valid = report_event[dir].valid && !flush_q;
    end

    // Show the headers taken this cycle
    assign check_trig_txn[dir] = '{
            valid: (s1_active[dir].valid && !flush_q) ? s1_active[dir].hdr_valid : '0,
            hdr: s1_active[dir].hdr
        };

    // Register the statistics increments
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stat_q[dir] <= '0;
      end else if (flush_q) begin
        stat_q[dir] <= '0;
      end else begin
        logic park_fail;
        logic park_unverifiable;
        park_fail = park_decide[dir] && park_result[dir] == CHECK_FAIL;
        park_unverifiable = park_decide[dir] && park_result[dir] == CHECK_UNVERIFIABLE &&
            ((park_head[dir].kind == PARK_CREDIT) ? cfg_check.credit_en : cfg_check.tag_en);
        stat_q[dir].unchecked <= unchecked[dir];
        stat_q[dir].credit_overflow <= s3_credit_fail_q[dir] +
            4'(cfg_check.credit_en && park_fail && park_head[dir].kind == PARK_CREDIT);
        stat_q[dir].tag_reuse <= s3_reuse_fail_q[dir] +
            4'(cfg_check.tag_en && park_fail && park_head[dir].kind == PARK_READ);
        stat_q[dir].unexpected <= s3_unexpected_fail_q[dir] +
            4'(cfg_check.tag_en && park_fail && park_head[dir].kind == PARK_COMPLETION);
        stat_q[dir].length_error <= s3_length_fail[dir] +
            4'(cfg_check.tag_en && park_length_valid[dir] && park_length_fail[dir]);
        stat_q[dir].timeout <= cfg_check.tag_en && timeout_stat[dir];
        stat_q[dir].unverifiable <= saturate_count(
            5'(s3_unverifiable_q[dir]) +
            5'(park_unverifiable) + 5'(cfg_check.tag_en ? length_doubt[dir] : '0) +
            5'(cfg_check.tag_en && park_length_valid[dir] && park_length_doubt[dir]) +
            5'(cfg_check.tag_en && timeout_doubt[dir])
        );
      end
    end

    assign check_regs_stat[dir] = stat_q[dir];
  end

  blm_check_tags u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush_q),
      .tick             (tick),
      .tick_ts          (tick_ts_q),
      .batch            (s1_batch_q),
      .batch_seq        (s1_seq),
      .decidable        (decidable),
      .park_room        (~park_full),
      .wait_done        (wait_done),
      .park_taken       (park_taken),
      .doubt            (table_doubt),
      .park_decide      (park_decide),
      .park_ready       (park_head_ready),
      .park_head        (park_head),
      .lane_served      (lane_served),
      .lane_result      (tag_result),
      .park_result      (tag_park_result),
      .length_fail      (length_fail),
      .length_doubt     (length_doubt),
      .park_length_valid(park_length_valid),
      .park_length_fail (park_length_fail),
      .park_length_doubt(park_length_doubt),
      .timeout_stat     (timeout_stat),
      .timeout_doubt    (timeout_doubt),
      .check_timer_event(timer_event)
  );

  assign check_timer_event = (cfg_check.tag_en && !flush_q) ? timer_event : '0;

  // The NAK timer and the sequence rules belong to the tracker and the matcher
  logic unused_cfg;
  assign unused_cfg = ^{cfg_check.nak_timeout, cfg_check.seq_en};

endmodule
