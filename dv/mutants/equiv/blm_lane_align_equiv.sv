// Lane aligner started from reset

module blm_lane_align_equiv
  import blm_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           flush,
    input  cfg_link_t      cfg,
    input  ts_t            now_before,
    input  pcs_beat_t      pcs_align_beat,
    input  mode_t          pcs_align_mode,
    input  align_verdict_t crc_align_verdict,
    output logic           align_fec_ready,
    output beat_data_t     align_fec_data,
    output ts_t            align_fec_ts,
    input  logic           fec_align_pop,
    output align_status_t  align_regs_status,
    output align_stat_t    align_regs_stat,
    output event_t         align_event
);

  // Hold the unit in reset in the first cycle of every trace
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  blm_lane_align #(
      .Dir(1'b0)
  ) u_unit (
      .clk              (clk),
      .rst_n            (rst_n & started),
      .flush            (flush),
      .cfg              (cfg),
      .now_before       (now_before),
      .pcs_align_beat   (pcs_align_beat),
      .pcs_align_mode   (pcs_align_mode),
      .crc_align_verdict(crc_align_verdict),
      .align_fec_ready  (align_fec_ready),
      .align_fec_data   (align_fec_data),
      .align_fec_ts     (align_fec_ts),
      .fec_align_pop    (fec_align_pop),
      .align_regs_status(align_regs_status),
      .align_regs_stat  (align_regs_stat),
      .align_event      (align_event)
  );

endmodule
