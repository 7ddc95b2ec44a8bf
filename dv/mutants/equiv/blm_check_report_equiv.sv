// Checker event report started from reset

module blm_check_report_equiv
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        flush,
    input  ts_t         now,
    input  logic        flit_done,
    input  seq_t        flit_seq,
    input  stamp_t      flit_stamp,
    input  count_t      flit_overrun,
    input  logic  [3:0] credit_fail,
    input  logic  [3:0] reuse_fail,
    input  logic  [3:0] unexpected_fail,
    input  logic  [3:0] length_fail,
    input  logic        park_event_valid,
    input  event_code_e park_event_code,
    input  seq_t        park_event_seq,
    input  stamp_t      park_event_stamp,
    input  logic        length_event_valid,
    input  seq_t        length_event_seq,
    input  stamp_t      length_event_stamp,
    input  logic  [1:0] length_pending,
    output logic        summary_busy,
    output logic        park_ready,
    output event_t      check_event
);

  // Hold the unit in reset in the first cycle of every trace
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  blm_check_report #(
      .Dir(1'b0)
  ) u_unit (
      .clk               (clk),
      .rst_n             (rst_n & started),
      .flush             (flush),
      .now               (now),
      .flit_done         (flit_done),
      .flit_seq          (flit_seq),
      .flit_stamp        (flit_stamp),
      .flit_overrun      (flit_overrun),
      .credit_fail       (credit_fail),
      .reuse_fail        (reuse_fail),
      .unexpected_fail   (unexpected_fail),
      .length_fail       (length_fail),
      .park_event_valid  (park_event_valid),
      .park_event_code   (park_event_code),
      .park_event_seq    (park_event_seq),
      .park_event_stamp  (park_event_stamp),
      .length_event_valid(length_event_valid),
      .length_event_seq  (length_event_seq),
      .length_event_stamp(length_event_stamp),
      .length_pending    (length_pending),
      .summary_busy      (summary_busy),
      .park_ready        (park_ready),
      .check_event       (check_event)
  );

endmodule
