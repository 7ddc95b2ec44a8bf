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
    input  order_t      [NumDir-1:0] frame_check_bound,
    output logic        [NumDir-1:0] check_frame_take,
    output txn_slots_t  [NumDir-1:0] check_trig_txn,
    output check_stat_t [NumDir-1:0] check_regs_stat,
    output event_t      [NumDir-1:0] check_event,
    output event_t                   check_timer_event
);

  localparam int unsigned CplTickW = $bits(cfg_check.cpl_tick);
  localparam int unsigned TickSources = NumDir + 1;

  // Table headers of an applied group that a bank held back, served ahead of every later header
  typedef struct packed {
    logic                    valid;
    dir_t                    dir;
    logic [Lanes-1:0]        lane_valid;
    dir_t [Lanes-1:0]        lane_table;
    bank_t [Lanes-1:0]       lane_bank;
    tag_access_t [Lanes-1:0] tag_access;
    wire_seq_t               seq;
    order_t                  ot;
  } waiting_t;

  // Seeds of a credit plan, one per class
  typedef credit_t [CreditClasses-1:0] class_seed_t;

  logic                                          settle;
  logic                                          settle_q;
  logic                                          pending;
  logic                                          clear_q;
  logic                                          clear_r_q;
  logic                                          clear_r2_q;
  logic          [   TsW-1:StampW]               now_high_before;
  order_t                                        clear_ot_q;
  tick_shift_t                                   tick_shift_q;
  logic                                          aging_on_q;

  // Intake
  group_t        [     NumDir-1:0]               head;
  logic          [     NumDir-1:0]               head_present;
  logic          [     NumDir-1:0]               second_valid;
  order_t        [     NumDir-1:0]               second_ot;
  order_t        [     NumDir-1:0]               next_ot;
  logic          [     NumDir-1:0][         1:0] next_index;
  order_t        [     NumDir-1:0]               last_ot;
  logic          [     NumDir-1:0]               last_live;
  order_t        [     NumDir-1:0]               bound_ot;
  logic          [     NumDir-1:0]               go;
  logic          [     NumDir-1:0][   Lanes-1:0] served;
  logic          [     NumDir-1:0]               head_done;
  logic          [     NumDir-1:0][         4:0] evict_unchecked;
  logic          [     NumDir-1:0]               drop;
  logic          [     NumDir-1:0]               cut_q;
  logic          [     NumDir-1:0]               drop_end_q;

  // Order
  order_t        [     NumDir-1:0]               watermark;
  logic          [     NumDir-1:0]               report_room;
  applied_t      [     NumDir-1:0]               applied_d;
  dir_t                                          first_d;

  // Accesses of both tables, indexed by table and bank
  logic          [     NumDir-1:0]               allow;
  logic          [     NumDir-1:0]               follow;
  logic          [     NumDir-1:0][   Lanes-1:0] lane_uses;
  dir_t          [     NumDir-1:0][   Lanes-1:0] lane_table;
  bank_t         [     NumDir-1:0][   Lanes-1:0] lane_bank;
  logic          [     NumDir-1:0][   Lanes-1:0] serve_alone;
  logic          [     NumDir-1:0][   Lanes-1:0] serve_after;
  logic          [     NumDir-1:0]               done_alone;
  logic          [     NumDir-1:0]               done_after;
  logic          [     NumDir-1:0]               park;
  logic          [     NumDir-1:0]               pop;
  logic          [     NumDir-1:0][   Lanes-1:0] fresh_d;
  waiting_t                                      waiting_q;
  waiting_t                                      waiting_n_q;
  logic                                          waiting_valid_n_q;
  logic          [      Lanes-1:0]               waiting_lanes_n_q;
  dir_t                                          park_dir;
  logic                                          waiting_clk;
  logic                                          bound_clk;
  logic                                          flush_clk;
  tag_access_t   [     NumDir-1:0][   Lanes-1:0] head_access;
  tag_access_t   [     NumDir-1:0][   Lanes-1:0] applied_access;
  logic          [     NumDir-1:0][TagBanks-1:0] waiting_holds;
  logic          [      Lanes-1:0]               waiting_serve;
  logic                                          waiting_left;
  logic          [     NumDir-1:0][TagBanks-1:0] access_waiting_d;
  logic          [     NumDir-1:0][TagBanks-1:0] service_reserve;
  logic          [     NumDir-1:0][TagBanks-1:0] access_valid_d;
  logic          [     NumDir-1:0][TagBanks-1:0] access_cpl_d;
  lane_t         [     NumDir-1:0][TagBanks-1:0] access_lane_d;
  credit_plan_t  [     NumDir-1:0]               plan_d;

  // Check stage
  applied_t      [     NumDir-1:0]               applied_q;
  applied_t      [     NumDir-1:0]               applied_n_q;
  logic          [     NumDir-1:0][   Lanes-1:0] fresh_q;
  logic          [     NumDir-1:0][TagBanks-1:0] access_waiting_q;
  credit_plan_t  [     NumDir-1:0]               plan_q;
  logic          [     NumDir-1:0][   Lanes-1:0] pending_d;
  logic          [     NumDir-1:0][   Lanes-1:0] pending_q;
  class_seed_t   [     NumDir-1:0]               seed_n_q;
  dir_t                                          first_q;
  logic          [     NumDir-1:0][TagBanks-1:0] access_valid_q;
  logic          [     NumDir-1:0][TagBanks-1:0] access_cpl_q;
  lane_t         [     NumDir-1:0][TagBanks-1:0] access_lane_q;
  tag_access_t   [     NumDir-1:0][TagBanks-1:0] access_q;
  wire_seq_t     [     NumDir-1:0][TagBanks-1:0] access_seq_q;
  tick_t         [     NumDir-1:0][TagBanks-1:0] access_tick_q;
  logic          [     NumDir-1:0][TagBanks-1:0] access_doubt_q;
  logic                                          cause_valid_q;
  order_t                                        cause_ot_q;
  order_t                                        sweep_bound_q;
  logic                                          aging;
  tick_shift_t                                   aging_shift;
  tick_t                                         bound_tick;
  tick_high_t                                    bound_high;
  doubt_span_t                                   span_new;
  doubt_span_t                                   span_old;
  order_t        [TickSources-1:0]               source_ot;
  tick_t         [TickSources-1:0]               source_tick;
  logic          [TickSources-1:0]               source_doubt;
  logic          [     NumDir-1:0]               sweep_advanced;
  order_t        [     NumDir-1:0]               watermark_q;
  check_result_e [     NumDir-1:0][   Lanes-1:0] credit_result;
  check_result_e [     NumDir-1:0][TagBanks-1:0] access_result;
  logic          [     NumDir-1:0][TagBanks-1:0] length_valid;
  check_result_e [     NumDir-1:0][TagBanks-1:0] length_result;
  late_event_t   [     NumDir-1:0]               timer_event;
  wide_tick_t    [     NumDir-1:0]               timer_due_tick;
  logic          [     NumDir-1:0]               timer_unverifiable;
  logic          [     NumDir-1:0]               timer_found;
  logic          [     NumDir-1:0]               timer_full;
  logic          [     NumDir-1:0]               timer_taken;
  logic                                          timer_turn_q;
  event_t                                        timer_event_q;
  wide_tick_t                                    timer_due_q;

  // Report stage
  logic          [     NumDir-1:0]               r_flit_end_q;
  logic          [     NumDir-1:0]               r_drop_end_q;
  wire_seq_t     [     NumDir-1:0]               r_seq_q;
  stamp_t        [     NumDir-1:0]               r_stamp_q;
  count_t        [     NumDir-1:0]               r_unchecked_q;
  check_result_e [     NumDir-1:0][   Lanes-1:0] r_credit_result;
  logic          [     NumDir-1:0][         2:0] r_credit;
  logic          [     NumDir-1:0][         2:0] r_reuse_q;
  logic          [     NumDir-1:0][         2:0] r_unexpected_q;
  logic          [     NumDir-1:0][         3:0] r_unverifiable_q;
  logic          [     NumDir-1:0][         2:0] r_length;
  logic          [     NumDir-1:0]               r2_flit_end_q;
  logic          [     NumDir-1:0]               r2_drop_end_q;
  wire_seq_t     [     NumDir-1:0]               r2_seq_q;
  wire_seq_t     [     NumDir-1:0]               r2_seq_n_q;
  stamp_t        [     NumDir-1:0]               r2_stamp_q;
  stamp_t        [     NumDir-1:0]               r2_stamp_n_q;
  count_t        [     NumDir-1:0]               r2_unchecked_q;
  count_t        [     NumDir-1:0]               r2_unchecked_n_q;
  logic          [     NumDir-1:0][         2:0] r2_reuse_q;
  logic          [     NumDir-1:0][         2:0] r2_unexpected_q;
  logic          [     NumDir-1:0][         2:0] r2_length_q;
  logic          [     NumDir-1:0][         2:0] r_length_unverifiable;
  logic          [     NumDir-1:0][         4:0] r_evict_unchecked_q;
  check_stat_t   [     NumDir-1:0]               stat_q;

  function automatic logic [2:0] count_lanes(input check_result_e [Lanes-1:0] result,
                                             input check_result_e match);
    logic [2:0] total;
    total = '0;
    for (int lane = 0; lane < Lanes; lane++) total = total + 3'(result[lane] == match);
    return total;
  endfunction

  // Period of a tick as a power of two, 2^8 to 2^24; 256 while aging is stopped
  function automatic tick_shift_t tick_shift_of(input logic [CplTickW-1:0] cycles);
    logic [CplTickW-1:0] below;
    tick_shift_t shift;
    below = cycles - 1'b1;
    shift = tick_shift_t'(TickShiftMin);
    for (int bit_index = TickShiftMin; bit_index < CplTickW; bit_index++) begin
      if (below[bit_index]) shift = tick_shift_t'(bit_index + 1);
    end
    return (cycles == '0) ? tick_shift_t'(TickShiftMin) : shift;
  endfunction

  // Take nothing new from the flush on, work off both group queues, and clear in the cycle after
  // the last group has left its queue and the last waiting header has had its table access. The
  // clear then follows the last applied headers down the result stages, so their checks are still
  // counted and reported, and drops only what was collected for a flit that it cut off.
  assign settle  = flush || settle_q;
  assign pending = waiting_q.lane_valid != '0 || head_present != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 1'b0;
      clear_q <= 1'b0;
      clear_r_q <= 1'b0;
      clear_r2_q <= 1'b0;
    end else begin
      settle_q <= settle && pending;
      clear_q <= settle && !pending;
      clear_r_q <= clear_q;
      clear_r2_q <= clear_r_q;
    end
  end

  // Register the tick period, which reaches many flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_shift_q <= tick_shift_t'(TickShiftMin);
      aging_on_q   <= 1'b0;
    end else begin
      tick_shift_q <= tick_shift_of(cfg_check.cpl_tick);
      aging_on_q   <= cfg_check.cpl_tick != '0;
    end
  end

  // Note the time of a flush, through a gate that opens only then
  blm_clock_gate u_flush_gate (
      .clk    (clk),
      .en     (flush || !rst_n),
      .test_en(1'b0),
      .gclk   (flush_clk)
  );

  always_ff @(posedge flush_clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_ot_q <= '0;
    end else begin
      clear_ot_q <= now[OrderW-1:0];
    end
  end

  //--------------------------------------------------------------------------------------------
  // Intake
  //--------------------------------------------------------------------------------------------

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_take
    blm_check_take u_take (
        .clk              (clk),
        .rst_n            (rst_n),
        .clear            (clear_q),
        .hold             (settle),
        .frame_check_beat (frame_check_beat[dir]),
        .frame_check_evict(frame_check_evict[dir]),
        .frame_check_bound(frame_check_bound[dir]),
        .served           (served[dir]),
        .head_done        (pop[dir]),
        .head_applied     (go[dir]),
        .check_frame_take (check_frame_take[dir]),
        .evict_unchecked  (evict_unchecked[dir]),
        .head             (head[dir]),
        .head_present     (head_present[dir]),
        .second_valid     (second_valid[dir]),
        .second_ot        (second_ot[dir]),
        .next_ot          (next_ot[dir]),
        .next_index       (next_index[dir]),
        .last_ot          (last_ot[dir]),
        .last_live        (last_live[dir]),
        .rest_ot          (bound_ot[dir])
    );

    // Bound the group order times of a direction's groups not yet applied
    assign watermark[dir] = head_present[dir] ? head[dir].ot :
        frame_check_beat[dir].valid ? next_ot[dir] : bound_ot[dir];
  end

  //--------------------------------------------------------------------------------------------
  // Common order and banks
  //--------------------------------------------------------------------------------------------

  // Compare each head with every bound of the other direction at once, then pick
  always_comb begin
    logic head0_first;
    logic [NumDir-1:0] beat_later;
    logic [NumDir-1:0] bound_later;
    logic [NumDir-1:0] second_later;
    logic [NumDir-1:0] last_later;
    logic [NumDir-1:0][OrderCmpW-1:0] head_beat;
    logic [NumDir-1:0][OrderCmpW-1:0] head_bound;
    logic [NumDir-1:0][OrderCmpW-1:0] beat_diff;
    logic [NumDir-1:0][OrderCmpW-1:0] bound_diff;

    head0_first = order_not_after(head[0].ot, head[1].ot);

    // Compare with the beat's base and the bound minus 3 by moving the offsets to the head, and
    // with the last group apart, because the next group is the later of the two
    for (int dir = 0; dir < NumDir; dir++) begin
      head_beat[dir]  = head[dir].ot[OrderCmpW-1:0] + OrderCmpW'(3) - OrderCmpW'(next_index[1-dir]);
      head_bound[dir] = head[dir].ot[OrderCmpW-1:0] + OrderCmpW'(3);
    end
    beat_diff[0] = frame_check_beat[1].ot[OrderCmpW-1:0] - head_beat[0];
    bound_diff[0] = frame_check_bound[1][OrderCmpW-1:0] - head_bound[0];
    last_later[0] = last_live[1] && order_not_after(head[0].ot, last_ot[1]);
    beat_later[0] = !beat_diff[0][OrderCmpW-1] || last_later[0];
    bound_later[0] = !bound_diff[0][OrderCmpW-1] || last_later[0];
    second_later[0] = order_not_after(head[0].ot, second_ot[1]);
    beat_diff[1] = head_beat[1] - frame_check_beat[0].ot[OrderCmpW-1:0];
    bound_diff[1] = head_bound[1] - frame_check_bound[0][OrderCmpW-1:0];
    last_later[1] = last_live[0] && order_before(head[1].ot, last_ot[0]);
    beat_later[1] = beat_diff[1][OrderCmpW-1] || last_later[1];
    bound_later[1] = bound_diff[1][OrderCmpW-1] || last_later[1];
    second_later[1] = order_before(head[1].ot, second_ot[0]);

    for (int dir = 0; dir < NumDir; dir++) begin
      logic free;
      logic room;
      logic waits;
      logic settle_first;
      waits = waiting_left && (head[dir].cause || (head[dir].flit_end && waiting_q.dir == dir_t'(dir)));
      free = !clear_q && !waits;
      room = free && (!head[dir].flit_end || report_room[dir]);

      // While the checker settles, the groups go in the order of their queue heads, because the
      // framers restart and their bounds no longer order anything. A group begun before the flush
      // goes on, and one without headers is applied unless its flit lost a group. Every other
      // group is dropped, and with it the rest of its flit.
      settle_first = !head_present[1-dir] || ((dir == 0) ? head0_first : !head0_first);
      drop[dir] = settle && head[dir].valid && !head[dir].credited &&
          (cut_q[dir] || head[dir].hdr_valid != '0) && free;
      if (settle) begin
        allow[dir] = head[dir].valid && (head[dir].credited || (head[dir].hdr_valid == '0 &&
            !cut_q[dir])) && room && settle_first;
        follow[dir] = head[dir].valid && head[dir].credited && room;
      end else begin
        allow[dir] = head[dir].valid && room &&
            (head_present[1-dir] ? ((dir == 0) ? head0_first : !head0_first) :
             frame_check_beat[1-dir].valid ? beat_later[dir] : bound_later[dir]);
        follow[dir] = head[dir].valid && room &&
            (second_valid[1-dir] ? second_later[dir] :
             frame_check_beat[1-dir].valid ? beat_later[dir] : bound_later[dir]);
      end
    end
  end

  // Serve the waiting headers first, each bank once and in slot order, and keep every other
  // header off their banks
  always_comb begin
    waiting_holds = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic blocked;
      blocked = service_reserve[waiting_q.lane_table[lane]][waiting_q.lane_bank[lane]] ||
          timer_full[waiting_q.lane_table[lane]];
      for (int earlier = 0; earlier < lane; earlier++) begin
        blocked = blocked || (waiting_q.lane_valid[earlier] &&
            waiting_q.lane_table[lane] == waiting_q.lane_table[earlier] &&
            waiting_q.lane_bank[lane] == waiting_q.lane_bank[earlier]);
      end
      waiting_serve[lane] = waiting_q.lane_valid[lane] && !blocked && !clear_q;
      if (waiting_q.lane_valid[lane]) begin
        waiting_holds[waiting_q.lane_table[lane]][waiting_q.lane_bank[lane]] = 1'b1;
      end
    end
    waiting_left = (waiting_q.lane_valid & ~waiting_serve) != '0;
  end

  // Find the bank conflicts of both heads for either order. A header waits only behind an
  // earlier header on its bank, so headers on free banks pass it.
  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [1:0] ttype;
        ttype = head[dir].hdr[lane][31:30];
        lane_uses[dir][lane] = head[dir].hdr_valid[lane] &&
            (ttype == TXN_READ || ttype == TXN_COMPLETION);
        lane_table[dir][lane] = (ttype == TXN_READ) ? dir_t'(dir) : !dir_t'(dir);
        lane_bank[dir][lane] = tag_bank(head[dir].hdr[lane][23:16]);
      end
    end
    for (int dir = 0; dir < NumDir; dir++) begin
      done_alone[dir] = 1'b1;
      done_after[dir] = 1'b1;
      for (int lane = 0; lane < Lanes; lane++) begin
        logic own_conflict;
        logic cross_conflict;
        own_conflict = lane_uses[dir][lane] &&
            (service_reserve[lane_table[dir][lane]][lane_bank[dir][lane]] ||
             waiting_holds[lane_table[dir][lane]][lane_bank[dir][lane]] ||
             timer_full[lane_table[dir][lane]]);
        for (int earlier = 0; earlier < lane; earlier++) begin
          own_conflict = own_conflict || (lane_uses[dir][lane] && lane_uses[dir][earlier] &&
              lane_table[dir][lane] == lane_table[dir][earlier] &&
              lane_bank[dir][lane] == lane_bank[dir][earlier]);
        end
        cross_conflict = 1'b0;
        for (int other = 0; other < Lanes; other++) begin
          cross_conflict = cross_conflict || (lane_uses[dir][lane] && lane_uses[1-dir][other] &&
              lane_table[dir][lane] == lane_table[1-dir][other] &&
              lane_bank[dir][lane] == lane_bank[1-dir][other]);
        end
        serve_alone[dir][lane] = head[dir].hdr_valid[lane] && !own_conflict;
        serve_after[dir][lane] = head[dir].hdr_valid[lane] && !own_conflict && !cross_conflict;
        done_alone[dir] = done_alone[dir] && !own_conflict;
        done_after[dir] = done_after[dir] && !own_conflict && !cross_conflict;
      end
    end
  end

  // Apply the earlier head in the common order, then the other one in the same cycle when
  // neither has a cause and the other comes before everything behind the first. A group that a
  // bank holds back keeps its banks, so no later header passes it on a bank. Its held headers
  // move to the waiting entry when that is free and the group does not end its flit, and the
  // second group's only when the first is applied whole, so the entry never passes the first.
  always_comb begin
    dir_t first;
    first = allow[0] ? 1'b0 : 1'b1;
    go = '0;
    served = '0;
    head_done = '0;
    park = '0;
    go[first] = allow[first];
    served[first] = go[first] ? serve_alone[first] : '0;
    go[!first] = go[first] && !head[first].cause && !head[!first].cause && follow[!first];
    served[!first] = go[!first] ? serve_after[!first] : '0;
    park[first] = go[first] && !done_alone[first] && !head[first].flit_end && !waiting_q.valid;
    park[!first] = go[!first] && !done_after[!first] && !head[!first].flit_end &&
        !waiting_q.valid && done_alone[first];
    head_done[first] = go[first] && (done_alone[first] || park[first]);
    head_done[!first] = go[!first] && (done_after[!first] || park[!first]);
    pop = head_done | drop;
    first_d = first;

    for (int dir = 0; dir < NumDir; dir++) begin
      applied_d[dir] = head[dir];
      applied_d[dir].valid = go[dir];
      applied_d[dir].hdr_valid = served[dir];
      applied_d[dir].flit_end = head_done[dir] && head[dir].flit_end;
      applied_d[dir].cause = head_done[dir] && head[dir].cause;
      applied_d[dir].unchecked = head_done[dir] ? head[dir].unchecked : '0;
      fresh_d[dir] = (go[dir] && !head[dir].credited) ? head[dir].hdr_valid : '0;
    end

    // Note the lane that each bank serves; the header itself is taken after the register
    access_valid_d = '0;
    access_lane_d = '0;
    access_cpl_d = '0;
    access_waiting_d = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (waiting_serve[lane]) begin
        access_valid_d[waiting_q.lane_table[lane]][waiting_q.lane_bank[lane]] = 1'b1;
        access_lane_d[waiting_q.lane_table[lane]][waiting_q.lane_bank[lane]] = lane_t'(lane);
        access_cpl_d[waiting_q.lane_table[lane]][waiting_q.lane_bank[lane]] =
            waiting_q.lane_table[lane] != waiting_q.dir;
        access_waiting_d[waiting_q.lane_table[lane]][waiting_q.lane_bank[lane]] = 1'b1;
      end
    end
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (served[dir][lane] && lane_uses[dir][lane]) begin
          access_valid_d[lane_table[dir][lane]][lane_bank[dir][lane]] = 1'b1;
          access_lane_d[lane_table[dir][lane]][lane_bank[dir][lane]] = lane_t'(lane);
          access_cpl_d[lane_table[dir][lane]][lane_bank[dir][lane]] =
              lane_table[dir][lane] != dir_t'(dir);
        end
      end
    end
  end

  // Note a flit that lost a group to a flush, and pass the end of a dropped flit to its report,
  // which discards what it collected. The end waits for the flit's waiting headers, whose results
  // are then discarded with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
      drop_end_q <= '0;
    end else begin
      for (int dir = 0; dir < NumDir; dir++) begin
        if (clear_q) begin
          cut_q[dir] <= 1'b0;
        end else if (drop[dir]) begin
          cut_q[dir] <= !head[dir].flit_end;
        end
        drop_end_q[dir] <= drop[dir] && head[dir].flit_end;
      end
    end
  end

  // Keep the held headers of a parked group, inverted like the applied groups. Its contents stay
  // for a cycle after its last header is served, because a new group parks only while the entry
  // is empty, and the access stage reads them then. The contents load only when a group parks,
  // through a clock gate, and the marks of the lanes still waiting change on the free clock.
  always_comb begin
    waiting_q = ~waiting_n_q;
    waiting_q.valid = !waiting_valid_n_q;
    waiting_q.lane_valid = ~waiting_lanes_n_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_valid_n_q <= 1'b1;
      waiting_lanes_n_q <= '1;
    end else if (clear_q) begin
      waiting_valid_n_q <= 1'b1;
      waiting_lanes_n_q <= '1;
    end else if (park != '0) begin
      waiting_valid_n_q <= 1'b0;
      waiting_lanes_n_q <= ~(lane_uses[park_dir] & ~served[park_dir]);
    end else begin
      waiting_lanes_n_q <= ~(waiting_q.lane_valid & ~waiting_serve);
      waiting_valid_n_q <= (waiting_q.lane_valid & ~waiting_serve) == '0;
    end
  end

  assign park_dir = park[1] ? 1'b1 : 1'b0;

  // The gate also opens during reset, so the contents take their reset value as the other
  // gated registers do
  blm_clock_gate u_waiting_gate (
      .clk    (clk),
      .en     ((park != '0 && !clear_q) || !rst_n),
      .test_en(1'b0),
      .gclk   (waiting_clk)
  );

  always_ff @(posedge waiting_clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_n_q <= '1;
    end else begin
      waiting_n_q <= ~waiting_t'{
          valid: 1'b1,
          dir: park_dir,
          lane_valid: '0,
          lane_table: lane_table[park_dir],
          lane_bank: lane_bank[park_dir],
          tag_access: head_access[park_dir],
          seq: head[park_dir].seq,
          ot: head[park_dir].ot
      };
    end
  end

  // Keep the applied groups and the seeds of their plans inverted, so the flops' inverted outputs
  // give them without inverters
  assign applied_q = ~applied_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_n_q <= '1;
      fresh_q <= '0;
      pending_q <= '0;
      seed_n_q <= '1;
      first_q <= 1'b0;
      access_valid_q <= '0;
      access_lane_q <= '0;
      access_cpl_q <= '0;
      access_waiting_q <= '0;
      cause_valid_q <= 1'b0;
      cause_ot_q <= '0;
    end else begin
      // A clear applies nothing, so applied_d holds no valid header or mark in that cycle
      applied_n_q <= ~applied_d;
      fresh_q <= clear_q ? '0 : fresh_d;
      pending_q <= pending_d;
      for (int dir = 0; dir < NumDir; dir++) begin
        seed_n_q[dir] <= ~plan_d[dir].first_seed;
      end
      first_q <= first_d;
      access_valid_q <= clear_q ? '0 : access_valid_d;
      access_lane_q <= access_lane_d;
      access_cpl_q <= access_cpl_d;
      access_waiting_q <= access_waiting_d;
      cause_valid_q <= !clear_q && (applied_d[0].cause || applied_d[1].cause);
      cause_ot_q <= applied_d[0].cause ? applied_d[0].ot : applied_d[1].ot;
    end
  end

  // Keep the bound from before the flush until two cycles after the clear. The framers' bounds
  // restart at 0 with the flush and the watermarks show 0 in the cycle after the clear, which is
  // no time, and a bound that far behind would end the flush's doubt at once.
  blm_clock_gate u_bound_gate (
      .clk    (clk),
      .en     ((!settle && !clear_q && !clear_r_q) || !rst_n),
      .test_en(1'b0),
      .gclk   (bound_clk)
  );

  always_ff @(posedge bound_clk or negedge rst_n) begin
    if (!rst_n) begin
      watermark_q   <= '0;
      sweep_bound_q <= '0;
    end else begin
      watermark_q <= watermark;
      sweep_bound_q <= order_min(
          order_min(watermark_q[0], watermark_q[1]), waiting_q.valid ? waiting_q.ot : watermark_q[0]
      );
    end
  end

  // Fold the headers that can reach a table, as they wait or once they are applied
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_fold
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      assign head_access[dir][lane] = tag_access_of(head[dir].hdr[lane]);
      assign applied_access[dir][lane] = tag_access_of(applied_q[dir].hdr[lane]);
    end
  end

  // Take each access from the lane it noted. A read of table T comes from direction T and a
  // completion from direction 1-T, from the group applied or from the waiting entry.
  for (genvar table_dir = 0; table_dir < NumDir; table_dir++) begin : g_access
    for (genvar bank = 0; bank < TagBanks; bank++) begin : g_bank
      logic source;
      logic from_waiting;
      tag_access_t access0;
      tag_access_t access1;
      tag_access_t access_waiting;
      assign from_waiting = access_waiting_q[table_dir][bank];
      assign access0 = applied_access[0][access_lane_q[table_dir][bank]];
      assign access1 = applied_access[1][access_lane_q[table_dir][bank]];
      assign access_waiting = waiting_q.tag_access[access_lane_q[table_dir][bank]];
      assign access_q[table_dir][bank] = from_waiting ? access_waiting : source ? access1 : access0;
      assign source = access_cpl_q[table_dir][bank] ? 1'(1 - table_dir) : 1'(table_dir);
      assign access_seq_q[table_dir][bank] = from_waiting ? waiting_q.seq : applied_q[source].seq;
      assign access_tick_q[table_dir][bank] = from_waiting ? source_tick[NumDir] :
          source_tick[{1'b0, source}];
      assign access_doubt_q[table_dir][bank] = from_waiting ? source_doubt[NumDir] :
          source_doubt[{1'b0, source}];
    end
  end

  // Tick the two applied groups and the waiting entry once, and keep one set of spans of doubt,
  // because both tables take the same causes and bound
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_source
    assign source_ot[dir] = applied_q[dir].ot;
  end
  assign source_ot[NumDir] = waiting_q.ot;

  blm_check_ticks #(
      .Sources(TickSources)
  ) u_ticks (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear_q),
      .clear_ot      (clear_ot_q),
      .aging_on      (aging_on_q),
      .tick_shift    (tick_shift_q),
      .cause_valid   (cause_valid_q),
      .cause_ot      (cause_ot_q),
      .sweep_bound   (sweep_bound_q),
      .sweep_advanced(&sweep_advanced),
      .source_ot     (source_ot),
      .aging         (aging),
      .shift         (aging_shift),
      .bound_tick    (bound_tick),
      .bound_high    (bound_high),
      .source_tick   (source_tick),
      .source_doubt  (source_doubt),
      .span_new      (span_new),
      .span_old      (span_old)
  );

  //--------------------------------------------------------------------------------------------
  // Credits and tables
  //--------------------------------------------------------------------------------------------

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    credit_t [CreditClasses-1:0] pool;
    credit_t [CreditClasses-1:0] granted_pool;
    credit_t [        Lanes-1:0] grant_limit;

    for (genvar k = 0; k < CreditClasses; k++) begin : g_pool
      assign pool[k] = cfg_check.credit_pool[k][dir];
      assign granted_pool[k] = cfg_check.credit_pool[k][1-dir];
    end

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_limit
      assign grant_limit[lane] = applied_q[1-dir].hdr[lane][CreditLimitW-1:0];
    end

    // Plan the credits of the head ahead of its check, all in its first cycle. Only the seeds,
    // which take a subtraction, and the pending marks are registered, and the rest of the plan is
    // formed again from the applied headers after the register.
    assign pending_d[dir] = head[dir].credited ? '0 : head[dir].hdr_valid;
    assign plan_d[dir] = credit_plan_of(pending_d[dir], head[dir].hdr, granted_pool);

    always_comb begin
      plan_q[dir] = credit_plan_of(pending_q[dir], applied_q[dir].hdr, granted_pool);
      plan_q[dir].first_seed = ~seed_n_q[dir];
    end

    blm_check_credit u_credit (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (clear_q),
        .pool       (pool),
        .own_valid  (applied_q[dir].valid),
        .own_cause  (applied_q[dir].cause),
        .own_plan   (plan_q[dir]),
        .grant_valid(applied_q[1-dir].valid),
        .grant_cause(applied_q[1-dir].cause),
        .grant_limit(grant_limit),
        .grant_plan (plan_q[1-dir]),
        .own_first  (first_q == dir_t'(dir)),
        .lane_result(credit_result[dir])
    );

    blm_check_tags #(
        .Dir(dir_t'(dir))
    ) u_tags (
        .clk               (clk),
        .rst_n             (rst_n),
        .clear             (clear_q),
        .sweep_stop        (settle),
        .tag_en            (cfg_check.tag_en),
        .aging             (aging),
        .bound_tick        (bound_tick),
        .bound_high        (bound_high),
        .span_new          (span_new),
        .span_old          (span_old),
        .access_valid      (access_valid_q[dir]),
        .access_cpl        (access_cpl_q[dir]),
        .access            (access_q[dir]),
        .access_seq        (access_seq_q[dir]),
        .access_tick       (access_tick_q[dir]),
        .access_doubt      (access_doubt_q[dir]),
        .timer_taken       (timer_taken[dir]),
        .sweep_advanced    (sweep_advanced[dir]),
        .service_reserve   (service_reserve[dir]),
        .timer_full        (timer_full[dir]),
        .access_result     (access_result[dir]),
        .length_valid      (length_valid[dir]),
        .length_result     (length_result[dir]),
        .timer_event       (timer_event[dir]),
        .timer_due_tick    (timer_due_tick[dir]),
        .timer_unverifiable(timer_unverifiable[dir]),
        .timer_found       (timer_found[dir])
    );
  end

  //--------------------------------------------------------------------------------------------
  // Results and reports
  //--------------------------------------------------------------------------------------------

  // Count the results of a cycle under the direction of the transaction that shows them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_flit_end_q <= '0;
      r_drop_end_q <= '0;
      r_seq_q <= '0;
      r_stamp_q <= '0;
      r_unchecked_q <= '0;
      r_reuse_q <= '0;
      r_unexpected_q <= '0;
      r_unverifiable_q <= '0;
      r_evict_unchecked_q <= '0;
    end else begin
      for (int dir = 0; dir < NumDir; dir++) begin
        logic [2:0] reuse;
        logic [2:0] unexpected;
        logic [3:0] unverifiable;
        reuse = '0;
        unexpected = '0;
        unverifiable = '0;
        for (int bank = 0; bank < TagBanks; bank++) begin
          if (access_valid_q[dir][bank] && !access_cpl_q[dir][bank]) begin
            reuse = reuse + 3'(access_result[dir][bank] == CHECK_FAIL);
            unverifiable = unverifiable + 4'(access_result[dir][bank] == CHECK_UNVERIFIABLE);
          end
          if (access_valid_q[1-dir][bank] && access_cpl_q[1-dir][bank]) begin
            unexpected   = unexpected + 3'(access_result[1-dir][bank] == CHECK_FAIL);
            unverifiable = unverifiable + 4'(access_result[1-dir][bank] == CHECK_UNVERIFIABLE);
          end
        end
        r_flit_end_q[dir] <= !clear_q && applied_q[dir].flit_end;
        r_drop_end_q[dir] <= drop_end_q[dir];
        r_seq_q[dir] <= applied_q[dir].seq;
        r_stamp_q[dir] <= applied_q[dir].stamp;
        r_unchecked_q[dir] <= clear_q ? '0 : applied_q[dir].unchecked;
        r_reuse_q[dir] <= clear_q ? '0 : reuse;
        r_unexpected_q[dir] <= clear_q ? '0 : unexpected;
        r_unverifiable_q[dir] <= clear_q ? '0 : unverifiable;
        r_evict_unchecked_q[dir] <= clear_q ? '0 : evict_unchecked[dir];
      end
    end
  end

  // Length results of table T belong to completions of direction 1-T
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_length
    // Credit results come two cycles after their headers
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      assign r_credit_result[dir][lane] = cfg_check.credit_en ? credit_result[dir][lane] : CHECK_PASS;
    end
    assign r_credit[dir] = count_lanes(r_credit_result[dir], CHECK_FAIL);

    always_comb begin
      r_length[dir] = '0;
      r_length_unverifiable[dir] = '0;
      for (int bank = 0; bank < TagBanks; bank++) begin
        if (length_valid[1-dir][bank]) begin
          r_length[dir] = r_length[dir] + 3'(length_result[1-dir][bank] == CHECK_FAIL);
          r_length_unverifiable[dir] = r_length_unverifiable[dir] +
              3'(length_result[1-dir][bank] == CHECK_UNVERIFIABLE);
        end
      end
    end
  end

  // Line the table results up with the credit results, which come a cycle later. The flit's
  // fields are kept inverted, which saves the inverters between the two stages.
  assign r2_seq_q = ~r2_seq_n_q;
  assign r2_stamp_q = ~r2_stamp_n_q;
  assign r2_unchecked_q = ~r2_unchecked_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_flit_end_q <= '0;
      r2_drop_end_q <= '0;
      r2_seq_n_q <= '1;
      r2_stamp_n_q <= '1;
      r2_unchecked_n_q <= '1;
      r2_reuse_q <= '0;
      r2_unexpected_q <= '0;
      r2_length_q <= '0;
    end else begin
      r2_flit_end_q <= r_flit_end_q;
      r2_drop_end_q <= r_drop_end_q;
      r2_seq_n_q <= ~r_seq_q;
      r2_stamp_n_q <= ~r_stamp_q;
      r2_unchecked_n_q <= ~r_unchecked_q;
      r2_reuse_q <= r_reuse_q;
      r2_unexpected_q <= r_unexpected_q;
      r2_length_q <= r_length;
    end
  end

  // Bits 63:16 of the time one period of the arrival stamp ago, for both reports
  assign now_high_before = now[TsW-1:StampW] - 1'b1;

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_report
    blm_check_report #(
        .Dir(dir_t'(dir))
    ) u_report (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear_r2_q || r2_drop_end_q[dir]),
        .now(now),
        .now_high_before(now_high_before),
        .flit_end(r2_flit_end_q[dir]),
        .flit_seq(r2_seq_q[dir]),
        .flit_stamp(r2_stamp_q[dir]),
        .add_unchecked(r2_unchecked_q[dir]),
        .add_credit(r_credit[dir]),
        .add_reuse(r2_reuse_q[dir]),
        .add_unexpected(r2_unexpected_q[dir]),
        .add_length(r2_length_q[dir]),
        .ends_in_flight(2'(applied_q[dir].flit_end) + 2'(r_flit_end_q[dir]) +
                        2'(r2_flit_end_q[dir])),
        .room(report_room[dir]),
        .check_event(check_event[dir])
    );
  end

  //--------------------------------------------------------------------------------------------
  // Timer port
  //--------------------------------------------------------------------------------------------

  // Take the two tables' timeouts in turn
  always_comb begin
    timer_taken = '0;
    if (timer_event[timer_turn_q].valid) begin
      timer_taken[timer_turn_q] = 1'b1;
    end else if (timer_event[!timer_turn_q].valid) begin
      timer_taken[!timer_turn_q] = 1'b1;
    end
    if (clear_q) timer_taken = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_turn_q <= 1'b0;
    end else if (timer_taken != '0) begin
      timer_turn_q <= !timer_taken[1];
    end
  end

  // Hold the timeout in a flop with its due tick, which becomes a time only after the flop, and
  // bits 63:32 of the time are those of now as the event leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_event_q <= '0;
      timer_due_q   <= '0;
    end else begin
      timer_event_q <= '0;
      timer_due_q   <= timer_due_tick[timer_taken[1]];
      for (int dir = 0; dir < NumDir; dir++) begin
        if (timer_taken[dir] && cfg_check.tag_en) begin
          timer_event_q <= '{
              valid: 1'b1,
              code: timer_event[dir].code,
              dir: timer_event[dir].dir,
              seq: seq_t'(timer_event[dir].seq),
              count: 8'd1,
              ts: '0
          };
        end
      end
    end
  end

  always_comb begin
    check_timer_event = timer_event_q;
    check_timer_event.ts = {now[TsW-1:OrderW], tick_start(timer_due_q, aging_shift)};
  end

  //--------------------------------------------------------------------------------------------
  // Trigger and statistics
  //--------------------------------------------------------------------------------------------

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_trig
    always_comb begin
      for (int lane = 0; lane < Lanes; lane++) begin
        check_trig_txn[dir].valid[lane] = fresh_q[dir][lane] && !clear_q;
        check_trig_txn[dir].hdr[lane]   = applied_q[dir].hdr[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      for (int dir = 0; dir < NumDir; dir++) begin
        logic [5:0] unverifiable;
        unverifiable = 6'(r_unverifiable_q[dir]) + 6'(r_length_unverifiable[dir]) +
            6'(count_lanes(r_credit_result[dir], CHECK_UNVERIFIABLE)) +
            6'(timer_unverifiable[dir] && cfg_check.tag_en);
        stat_q[dir].unchecked <= r_evict_unchecked_q[dir];
        stat_q[dir].credit_overflow <= 4'(r_credit[dir]);
        stat_q[dir].tag_reuse <= 4'(r_reuse_q[dir]);
        stat_q[dir].unexpected <= 4'(r_unexpected_q[dir]);
        stat_q[dir].length_error <= 4'(r_length[dir]);
        stat_q[dir].timeout <= timer_found[dir] && cfg_check.tag_en;
        stat_q[dir].unverifiable <= (unverifiable > 6'd15) ? 4'd15 : unverifiable[3:0];
        stat_q[dir].event_lost <= 1'b0;
      end
    end
  end

  assign check_regs_stat = stat_q;

endmodule
