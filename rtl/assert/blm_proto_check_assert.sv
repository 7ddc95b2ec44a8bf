// Protocol checker checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_proto_check_assert
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   flush,
    input logic                                   flush_q,
    input frame_beat_t [NumDir-1:0]               frame_check_beat,
    input logic        [NumDir-1:0]               frame_check_evict,
    input logic        [NumDir-1:0]               check_frame_take,
    input event_t      [NumDir-1:0]               check_event,
    input event_t                                 check_timer_event,
    input logic        [NumDir-1:0][TagBanks-1:0] service_reserve,
    input logic        [NumDir-1:0][TagBanks-1:0] access_valid_d,
    input logic        [NumDir-1:0][   Lanes-1:0] served,
    input logic        [NumDir-1:0][   Lanes-1:0] lane_uses,
    input dir_t        [NumDir-1:0][   Lanes-1:0] lane_table,
    input bank_t       [NumDir-1:0][   Lanes-1:0] lane_bank,
    input applied_t    [NumDir-1:0]               applied_d,
    input logic        [NumDir-1:0][TagBanks-1:0] access_valid_q,
    input logic                                   cause_valid_q,
    input dir_t                                   first_d
);

  // Position of the last applied item in the common order
  order_t last_ot_q;
  dir_t last_dir_q;
  logic last_valid_q;
  logic [NumDir-1:0][TagBanks-1:0][3:0] bank_users;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic in_order(input order_t ot, input dir_t dir, input order_t after_ot,
                                    input dir_t after_dir);
    return order_before(after_ot, ot) ||
        (ot[OrderCmpW-1:0] == after_ot[OrderCmpW-1:0] && dir >= after_dir);
  endfunction

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    // A take names a shown beat and never falls in the cycle the checker clears
    a_take_shown :
    assert property (check_frame_take[dir] |-> frame_check_beat[dir].valid && !flush_q);

    // A beat that is neither taken nor evicted is shown unchanged in the next cycle. The framer
    // shows nothing in the flush cycle, a cycle before the checker's registered flush.
    a_beat_held :
    assert property (disable iff (!rst_n || flush || flush_q)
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
      a_bank_exclusive :
      assert property (bank_users[table_dir][bank] <= 4'd1);
    end
  end

  // The tables see no access or cause while they clear
  a_clear_quiet :
  assert property (flush_q |-> access_valid_q == '0 && !cause_valid_q);

  // The second direction of a cycle follows only a first one that completed
  a_second_follows :
  assert property (applied_d[!first_d].valid |-> applied_d[first_d].valid &&
      !applied_d[first_d].cause);

  a_timer_code :
  assert property (check_timer_event.valid |-> check_timer_event.count == 8'd1 &&
      check_timer_event.code == EV_COMPLETION_TIMEOUT);

  // Track the common order of applied items
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_ot_q <= '0;
      last_dir_q <= 1'b0;
    end else if (flush_q) begin
      last_valid_q <= 1'b0;
    end else if (applied_d[!first_d].valid) begin
      last_valid_q <= 1'b1;
      last_ot_q <= applied_d[!first_d].ot;
      last_dir_q <= !first_d;
    end else if (applied_d[first_d].valid) begin
      last_valid_q <= 1'b1;
      last_ot_q <= applied_d[first_d].ot;
      last_dir_q <= first_d;
    end
  end

  // Applied order times never decrease in the common order, and ties go to direction 0
  a_order_first :
  assert property (disable iff (!rst_n || flush_q)
      applied_d[first_d].valid && last_valid_q |->
      in_order(
      applied_d[first_d].ot, first_d, last_ot_q, last_dir_q
  ));

  a_order_second :
  assert property (disable iff (!rst_n || flush_q) applied_d[!first_d].valid |-> in_order(
      applied_d[!first_d].ot, !first_d, applied_d[first_d].ot, first_d
  ));

endmodule

bind blm_proto_check blm_proto_check_assert u_proto_check_assert (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .flush_q          (flush_q),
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
    .cause_valid_q    (cause_valid_q),
    .first_d          (first_d)
);
