// FEC decoder started from reset, beats compared while valid

module blm_fec_dec_equiv
  import blm_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic       [NumDir-1:0] align_fec_ready,
    input  beat_data_t [NumDir-1:0] align_fec_data,
    input  ts_t        [NumDir-1:0] align_fec_ts,
    output logic       [NumDir-1:0] fec_align_pop,
    output beat_t                   fec_crc_beat,
    output fec_info_t               fec_crc_info
);

  beat_t unit_beat;

  // Hold the unit in reset in the first cycle of every trace
  logic  started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  blm_fec_dec u_unit (
      .clk            (clk),
      .rst_n          (rst_n & started),
      .flush          (flush),
      .align_fec_ready(align_fec_ready),
      .align_fec_data (align_fec_data),
      .align_fec_ts   (align_fec_ts),
      .fec_align_pop  (fec_align_pop),
      .fec_crc_beat   (unit_beat),
      .fec_crc_info   (fec_crc_info)
  );

  // Compare a beat only while it is valid, because an idle beat's fields carry no meaning
  assign fec_crc_beat = unit_beat.valid ? unit_beat : '0;

endmodule
