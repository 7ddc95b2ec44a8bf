// Protocol checker checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_proto_check_assert
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush,
    input frame_beat_t [NumDir-1:0]              frame_check_beat,
    input logic        [NumDir-1:0]              frame_check_evict,
    input logic        [NumDir-1:0]              check_frame_take,
    input ts_t         [NumDir-1:0]              rebuild_check_mark,
    input event_t      [NumDir-1:0]              check_event,
    input event_t                                check_timer_event,
    input check_stat_t [NumDir-1:0]              check_regs_stat,
    input logic        [NumDir-1:0][TagBanks-1:0] service_reserve,
    input logic        [NumDir-1:0][TagBanks-1:0] bank_valid_d
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    // The rebuilder's mark never moves back; the watermark relies on it
    a_mark_rises :
    assert property (!$past(flush) |-> rebuild_check_mark[dir] >= $past(rebuild_check_mark[dir]));

    // A take names a beat that is shown
    a_take_shown :
    assert property (check_frame_take[dir] |-> frame_check_beat[dir].valid);

    // A held beat leaves within a bounded time while the banks are shared
    a_take_progress :
    assert property (disable iff (!rst_n || flush)
        frame_check_beat[dir].valid |-> ##[0:40] (check_frame_take[dir] || frame_check_evict[dir] ||
                                                  !frame_check_beat[dir].valid));

    // Events of a direction carry it and a checker code
    a_event_code :
    assert property (check_event[dir].valid |->
        check_event[dir].dir == dir_t'(dir) && check_event[dir].count != '0 &&
        check_event[dir].code inside {EV_CHECK_OVERRUN, EV_CREDIT_OVERFLOW, EV_TAG_REUSE,
                                      EV_UNEXPECTED_COMPLETION, EV_LENGTH_ERROR});

    // Every unchecked header is reported in an overrun event
    a_overrun_reported :
    assert property (disable iff (!rst_n || flush) check_regs_stat[dir].unchecked != '0 |->
        ##[1:64] (check_event[dir].valid && check_event[dir].code == EV_CHECK_OVERRUN));

    // A bank reserved for the table's service serves no header
    a_reserve_kept :
    assert property ((service_reserve[dir] & bank_valid_d[dir]) == '0);
  end

  // Only the early queue reports several completions of one flit in one event
  a_timer_code :
  assert property (check_timer_event.valid |-> check_timer_event.count != '0 &&
      check_timer_event.count <= 8'(EarlyMerge) &&
      (check_timer_event.count == 8'd1 || check_timer_event.code == EV_UNEXPECTED_COMPLETION) &&
      check_timer_event.code inside {EV_COMPLETION_TIMEOUT, EV_UNEXPECTED_COMPLETION,
                                     EV_LENGTH_ERROR});

endmodule

bind blm_proto_check blm_proto_check_assert u_proto_check_assert (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (flush),
    .frame_check_beat  (frame_check_beat),
    .frame_check_evict (frame_check_evict),
    .check_frame_take  (check_frame_take),
    .rebuild_check_mark(rebuild_check_mark),
    .check_event       (check_event),
    .check_timer_event (check_timer_event),
    .check_regs_stat   (check_regs_stat),
    .service_reserve   (service_reserve),
    .bank_valid_d      (bank_valid_d)
);
