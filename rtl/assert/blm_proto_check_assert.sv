// Protocol checker checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_proto_check_assert
  import blm_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     flush,
    input ts_t         [NumDir-1:0]                 rebuild_check_mark,
    input event_t      [NumDir-1:0]                 check_event,
    input event_t                                   check_timer_event,
    input logic        [NumDir-1:0]                 batch_take,
    input logic        [NumDir-1:0]                 s1_done,
    input logic        [NumDir-1:0]                 park_push,
    input logic        [NumDir-1:0]                 park_full,
    input check_stat_t [NumDir-1:0]                 check_regs_stat
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    // The rebuilder's mark never moves back; the watermark relies on it
    a_mark_rises :
    assert property (!$past(flush) |-> rebuild_check_mark[dir] >= $past(rebuild_check_mark[dir]));

    // Events of a direction carry it and a checker code
    a_event_code :
    assert property (check_event[dir].valid |->
        check_event[dir].dir == dir_t'(dir) && check_event[dir].count != '0 &&
        check_event[dir].code inside {EV_CHECK_OVERRUN, EV_CREDIT_OVERFLOW, EV_TAG_REUSE,
                                      EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR});

    // A parked check is pushed only where there is room
    a_park_room :
    assert property (park_push[dir] |-> !park_full[dir]);

    // A presentation held back by a busy bank or a wait for a decision is finished in time
    a_batch_progress :
    assert property (!s1_done[dir] |-> ##[1:24] s1_done[dir]);

    // Every unchecked header is counted in the cycle it is lost
    a_overrun_reported :
    assert property (disable iff (!rst_n || flush) check_regs_stat[dir].unchecked != '0 |->
        ##[1:64] (check_event[dir].valid && check_event[dir].code == EV_CHECK_OVERRUN));
  end

  a_timer_code :
  assert property (check_timer_event.valid |->
      check_timer_event.code == EV_COMPLETION_TIMEOUT && check_timer_event.count == 8'd1);

endmodule

bind blm_proto_check blm_proto_check_assert u_proto_check_assert (
    .clk                (clk),
    .rst_n              (rst_n),
    .flush              (flush),
    .rebuild_check_mark (rebuild_check_mark),
    .check_event        (check_event),
    .check_timer_event  (check_timer_event),
    .batch_take         (batch_take),
    .s1_done            (s1_done),
    .park_push          (park_push),
    .park_full          (park_full),
    .check_regs_stat    (check_regs_stat)
);
