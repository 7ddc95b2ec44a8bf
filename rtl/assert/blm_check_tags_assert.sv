// Checker tag table checks

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_check_tags_assert
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic [TagBanks-1:0]  bank_valid,
    input logic [TagBanks-1:0]  service_reserve,
    input logic                 defer_load,
    input logic                 defer_valid_q,
    input logic                 timer_push_service,
    input logic                 timer_push_lane,
    input logic [$clog2(TimerDepth+1)-1:0] timer_count_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear);

  // A reserved bank is left to the service in the next cycle
  a_service_alone :
  assert property (($past(service_reserve) & bank_valid) == '0);

  // The deferred write holds one access at a time
  a_defer_single :
  assert property (defer_load |-> !defer_valid_q);

  // The sweep issues an access only when its event will find room
  a_timer_room :
  assert property (timer_push_service |-> timer_count_q < ($clog2(TimerDepth+1))'(TimerDepth));

  cover property (timer_push_lane);

endmodule

bind blm_check_tags blm_check_tags_assert u_check_tags_assert (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear             (clear),
    .bank_valid        (bank_valid),
    .service_reserve   (service_reserve),
    .defer_load        (defer_load),
    .defer_valid_q     (defer_valid_q),
    .timer_push_service(timer_push_service),
    .timer_push_lane   (timer_push_lane),
    .timer_count_q     (timer_count_q)
);
