// CRC checker started from reset

module blm_crc_chk_equiv
  import blm_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  beat_t                       fec_crc_beat,
    input  fec_info_t                   fec_crc_info,
    output beat_t                       crc_down_beat,
    output verdict_t                    crc_down_verdict,
    output align_verdict_t [NumDir-1:0] crc_align_verdict,
    output crc_stat_t      [NumDir-1:0] crc_regs_stat,
    output event_t                      crc_event
);

  // Hold the unit in reset in the first cycle of every trace
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  blm_crc_chk u_unit (
      .clk              (clk),
      .rst_n            (rst_n & started),
      .flush            (flush),
      .fec_crc_beat     (fec_crc_beat),
      .fec_crc_info     (fec_crc_info),
      .crc_down_beat    (crc_down_beat),
      .crc_down_verdict (crc_down_verdict),
      .crc_align_verdict(crc_align_verdict),
      .crc_regs_stat    (crc_regs_stat),
      .crc_event        (crc_event)
  );

endmodule
