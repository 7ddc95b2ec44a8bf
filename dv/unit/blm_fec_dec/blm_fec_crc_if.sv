// CRC checker outputs seen by the chain testbench

interface blm_fec_crc_if (
    input logic clk
);

  import blm_pkg::*;

  beat_t                       crc_down_beat;
  verdict_t                    crc_down_verdict;
  align_verdict_t [NumDir-1:0] crc_align_verdict;
  crc_stat_t      [NumDir-1:0] crc_regs_stat;
  event_t                      crc_event;

  // Sample just before the edge
  clocking cb @(posedge clk);
    default input #1step;
    input crc_down_beat;
    input crc_down_verdict;
    input crc_align_verdict;
    input crc_regs_stat;
    input crc_event;
  endclocking

endinterface
