// Protocol checker checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_proto_check_assert
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         flush,
    input logic                                         settle_q,
    input logic                                         clear_q,
    input frame_beat_t [NumDir-1:0]                     frame_check_beat,
    input logic        [NumDir-1:0]                     frame_check_evict,
    input logic        [NumDir-1:0]                     check_frame_take,
    input event_t      [NumDir-1:0]                     check_event,
    input event_t                                       check_timer_event,
    input logic        [NumDir-1:0][TagBanks-1:0]       service_reserve,
    input logic        [NumDir-1:0][TagBanks-1:0]       access_valid_d,
    input logic        [NumDir-1:0][   Lanes-1:0]       served,
    input logic        [NumDir-1:0][   Lanes-1:0]       lane_uses,
    input dir_t        [NumDir-1:0][   Lanes-1:0]       lane_table,
    input bank_t       [NumDir-1:0][   Lanes-1:0]       lane_bank,
    input applied_t    [NumDir-1:0]                     applied_d,
    input logic        [NumDir-1:0][TagBanks-1:0]       access_valid_q,
    input logic        [NumDir-1:0][TagBanks-1:0]       access_cpl_q,
    input logic        [NumDir-1:0][TagBanks-1:0]       access_waiting_q,
    input order_t      [  NumDir:0]                     source_ot,
    input lane_t       [NumDir-1:0][TagBanks-1:0]       access_lane_q,
    input logic        [NumDir-1:0][   Lanes-1:0][31:0] applied_hdr,
    input order_t                                       sweep_bound_q,
    input logic                                         cause_valid_q,
    input dir_t                                         first_d,
    input logic                                         waiting_valid,
    input dir_t                                         waiting_dir,
    input logic        [ Lanes-1:0]                     waiting_lanes,
    input logic        [ Lanes-1:0]                     waiting_serve,
    input dir_t        [ Lanes-1:0]                     waiting_table,
    input bank_t       [ Lanes-1:0]                     waiting_bank,
    input logic        [NumDir-1:0]                     park,
    input logic        [NumDir-1:0]                     head_present
);

  // Largest distance of an access above the sweep's bound, below two of the shortest periods
  localparam order_t BoundSpread = order_t'(512);

  // Position of the last applied item in the common order
  order_t last_ot_q;
  dir_t last_dir_q;
  logic last_valid_q;
  logic [13:0] last_age_q;
  logic [NumDir-1:0][TagBanks-1:0][3:0] bank_users;
  logic [7:0] settle_cycles_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic in_order(input order_t ot, input dir_t dir, input order_t after_ot,
                                    input dir_t after_dir);
    return order_before(after_ot, ot) ||
        (ot[OrderCmpW-1:0] == after_ot[OrderCmpW-1:0] && dir >= after_dir);
  endfunction

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    // A take names a shown beat and never falls between a flush and the cycle after its clear
    a_take_shown :
    assert property (check_frame_take[dir] |->
        frame_check_beat[dir].valid && !flush && !settle_q && !clear_q);

    // The hold memory is empty after a flush and fills far more slowly than the checker
    // settles, so the framer evicts nothing while the checker leaves its beats waiting
    a_settle_no_evict :
    assert property (flush || settle_q || clear_q |->
        !(frame_check_beat[dir].valid && frame_check_evict[dir]));

    // A beat that is neither taken nor evicted is shown unchanged in the next cycle
    a_beat_held :
    assert property (disable iff (!rst_n || flush || clear_q)
        frame_check_beat[dir].valid && !check_frame_take[dir] && !frame_check_evict[dir] |=>
        $stable(
        frame_check_beat[dir]
    ));

    // A bank reserved for the table's own service serves no header
    a_reserve_kept :
    assert property ((service_reserve[dir] & access_valid_d[dir]) == '0);

    // Events of a direction carry it and a checker code
    a_event_code :
    assert property (check_event[dir].valid |->
        check_event[dir].dir == dir_t'(dir) && check_event[dir].count != '0 &&
        check_event[dir].code inside {EV_CHECK_OVERRUN, EV_CREDIT_OVERFLOW, EV_TAG_REUSE,
                                      EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR});
  end

  // Headers of one cycle use distinct banks of each table
  always_comb begin
    bank_users = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (waiting_serve[lane]) begin
        bank_users[waiting_table[lane]][waiting_bank[lane]] =
            bank_users[waiting_table[lane]][waiting_bank[lane]] + 1'b1;
      end
    end
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (served[dir][lane] && lane_uses[dir][lane]) begin
          bank_users[lane_table[dir][lane]][lane_bank[dir][lane]] =
              bank_users[lane_table[dir][lane]][lane_bank[dir][lane]] + 1'b1;
        end
      end
    end
  end

  for (genvar table_dir = 0; table_dir < NumDir; table_dir++) begin : g_table
    for (genvar bank = 0; bank < TagBanks; bank++) begin : g_bank
      order_t access_ot;
      lane_t  access_lane;
      dir_t   access_source;
      bank_t  access_bank;

      a_bank_exclusive :
      assert property (bank_users[table_dir][bank] <= 4'd1);

      // Find the order time and bank of each access from its source
      assign access_ot = access_waiting_q[table_dir][bank] ? source_ot[NumDir] :
          source_ot[access_source];
      assign access_lane = access_lane_q[table_dir][bank];
      assign access_source = access_cpl_q[table_dir][bank] ? dir_t'(1 - table_dir) :
          dir_t'(table_dir);
      assign access_bank = access_waiting_q[table_dir][bank] ? waiting_bank[access_lane] : tag_bank(
          applied_hdr[access_source][access_lane][23:16]
      );

      // Every access lies within two ticks of the bound, so a 3-bit age tells a fresh read from
      // a timed-out one
      a_access_near_bound :
      assert property (access_valid_q[table_dir][bank] |->
          (access_ot - sweep_bound_q) < BoundSpread);

      // Each access uses the bank of its tag
      a_bank_of_tag :
      assert property (access_valid_q[table_dir][bank] |-> access_bank == bank[1:0]);
    end
  end

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_waiting
    // A flit ends no earlier than its waiting headers, so its events hold their results
    a_end_after_waiting :
    assert property (applied_d[dir].flit_end && waiting_dir == dir_t'(dir) |->
        (waiting_lanes & ~waiting_serve) == '0);

    // A cause comes after every waiting header in the common order
    a_cause_after_waiting :
    assert property (applied_d[dir].cause |-> (waiting_lanes & ~waiting_serve) == '0);
  end

  // A group parks only in an empty waiting entry, and one group a cycle
  a_park_empty :
  assert property (park != '0 |-> !waiting_valid && park != 2'b11);

  // The tables see no access or cause while they clear
  a_clear_quiet :
  assert property (clear_q |-> access_valid_q == '0 && !cause_valid_q);

  // Every group taken before a flush is applied or dropped before its clear, and nothing is taken
  // until after the clear, so no group of a flit from before the flush is applied after it
  a_clear_empty :
  assert property (clear_q |-> head_present == '0 && waiting_lanes == '0);

  // Count the cycles from a flush to its clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_cycles_q <= '0;
    end else if (flush || settle_q) begin
      settle_cycles_q <= !settle_q ? 8'd1 : settle_cycles_q + 8'(settle_cycles_q != '1);
    end else begin
      settle_cycles_q <= '0;
    end
  end

  // The clear comes within SettleCycles of the flush
  a_settle_bound :
  assert property (settle_cycles_q <= 8'(SettleCycles));

  // The second direction of a cycle follows only a first one that completed
  a_second_follows :
  assert property (applied_d[!first_d].valid |-> applied_d[first_d].valid &&
      !applied_d[first_d].cause);

  a_timer_code :
  assert property (check_timer_event.valid |-> check_timer_event.count == 8'd1 &&
      check_timer_event.code == EV_COMPLETION_TIMEOUT);

  // Track the common order of applied items. A position older than 2^14 cycles is forgotten,
  // because times are compared modulo 2^16 and a direction may be idle that long.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_ot_q <= '0;
      last_dir_q <= 1'b0;
      last_age_q <= '0;
    end else if (clear_q || last_age_q == '1) begin
      last_valid_q <= 1'b0;
      last_age_q   <= '0;
    end else if (applied_d[!first_d].valid && !applied_d[!first_d].credited) begin
      last_valid_q <= 1'b1;
      last_age_q <= '0;
      last_ot_q <= applied_d[!first_d].ot;
      last_dir_q <= !first_d;
    end else if (applied_d[first_d].valid && !applied_d[first_d].credited) begin
      last_valid_q <= 1'b1;
      last_age_q <= '0;
      last_ot_q <= applied_d[first_d].ot;
      last_dir_q <= first_d;
    end else if (last_valid_q) begin
      last_age_q <= last_age_q + 1'b1;
    end
  end

  // Group order times never decrease within a direction, which the raise to the last group keeps
  order_t [NumDir-1:0] own_last_q;
  logic [NumDir-1:0] own_valid_q;
  logic [NumDir-1:0][13:0] own_age_q;

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_own
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        own_last_q[dir]  <= '0;
        own_valid_q[dir] <= 1'b0;
        own_age_q[dir]   <= '0;
      end else if (clear_q || own_age_q[dir] == '1) begin
        own_valid_q[dir] <= 1'b0;
        own_age_q[dir]   <= '0;
      end else if (applied_d[dir].valid && !applied_d[dir].credited) begin
        own_last_q[dir]  <= applied_d[dir].ot;
        own_valid_q[dir] <= 1'b1;
        own_age_q[dir]   <= '0;
      end else if (own_valid_q[dir]) begin
        own_age_q[dir] <= own_age_q[dir] + 1'b1;
      end
    end

    a_group_order_rises :
    assert property (disable iff (!rst_n || clear_q)
        applied_d[dir].valid && !applied_d[dir].credited && own_valid_q[dir] |->
        !order_before(
        applied_d[dir].ot, own_last_q[dir]
    ));
  end

  // Applied order times never decrease in the common order, and ties go to direction 0
  a_order_first :
  assert property (disable iff (!rst_n || clear_q)
      applied_d[first_d].valid && !applied_d[first_d].credited && last_valid_q |->
      in_order(
      applied_d[first_d].ot, first_d, last_ot_q, last_dir_q
  ));

  a_order_second :
  assert property (disable iff (!rst_n || clear_q) applied_d[!first_d].valid |-> in_order(
      applied_d[!first_d].ot, !first_d, applied_d[first_d].ot, first_d
  ));

endmodule

bind blm_proto_check blm_proto_check_assert u_proto_check_assert (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .settle_q         (settle_q),
    .clear_q          (clear_q),
    .frame_check_beat (frame_check_beat),
    .frame_check_evict(frame_check_evict),
    .check_frame_take (check_frame_take),
    .check_event      (check_event),
    .check_timer_event(check_timer_event),
    .service_reserve  (service_reserve),
    .access_valid_d   (access_valid_d),
    .served           (served),
    .lane_uses        (lane_uses),
    .lane_table       (lane_table),
    .lane_bank        (lane_bank),
    .applied_d        (applied_d),
    .access_valid_q   (access_valid_q),
    .access_cpl_q     (access_cpl_q),
    .access_waiting_q (access_waiting_q),
    .source_ot        (source_ot),
    .access_lane_q    (access_lane_q),
    .applied_hdr      ({applied_q[1].hdr, applied_q[0].hdr}),
    .sweep_bound_q    (sweep_bound_q),
    .cause_valid_q    (cause_valid_q),
    .first_d          (first_d),
    .waiting_valid    (waiting_q.valid),
    .waiting_dir      (waiting_q.dir),
    .waiting_lanes    (waiting_q.lane_valid),
    .waiting_serve    (waiting_serve),
    .waiting_table    (waiting_q.lane_table),
    .waiting_bank     (waiting_q.lane_bank),
    .park             (park),
    .head_present     (head_present)
);
