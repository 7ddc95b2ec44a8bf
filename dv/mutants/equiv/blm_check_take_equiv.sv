// Checker's header take started from reset

module blm_check_take_equiv
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    hold,
    input  frame_beat_t             frame_check_beat,
    input  logic                    frame_check_evict,
    input  order_t                  frame_check_bound,
    input  logic        [Lanes-1:0] served,
    input  logic                    head_done,
    input  logic                    head_applied,
    output logic                    check_frame_take,
    output logic        [      4:0] evict_unchecked,
    output group_t                  head,
    output logic                    head_present,
    output logic                    second_valid,
    output order_t                  second_ot,
    output order_t                  next_ot,
    output order_t                  rest_ot,
    output logic        [      1:0] next_index,
    output order_t                  last_ot,
    output logic                    last_live
);

  // Hold the unit in reset in the first cycle of every trace
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  blm_check_take u_unit (
      .clk              (clk),
      .rst_n            (rst_n & started),
      .clear            (clear),
      .hold             (hold),
      .frame_check_beat (frame_check_beat),
      .frame_check_evict(frame_check_evict),
      .frame_check_bound(frame_check_bound),
      .served           (served),
      .head_done        (head_done),
      .head_applied     (head_applied),
      .check_frame_take (check_frame_take),
      .evict_unchecked  (evict_unchecked),
      .head             (head),
      .head_present     (head_present),
      .second_valid     (second_valid),
      .second_ot        (second_ot),
      .next_ot          (next_ot),
      .rest_ot          (rest_ot),
      .next_index       (next_index),
      .last_ot          (last_ot),
      .last_live        (last_live)
  );

endmodule
