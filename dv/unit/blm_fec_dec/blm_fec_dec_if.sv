// FEC decoder testbench interface

interface blm_fec_dec_if (
    input logic clk
);

  import blm_pkg::*;

  logic                    rst_n;
  logic                    flush;
  logic       [NumDir-1:0] align_fec_ready;
  beat_data_t [NumDir-1:0] align_fec_data;
  ts_t        [NumDir-1:0] align_fec_ts;
  logic       [NumDir-1:0] fec_align_pop;
  beat_t                   fec_crc_beat;
  fec_info_t               fec_crc_info;

  // Sample just before the edge
  clocking cb @(posedge clk);
    default input #1step;
    input fec_align_pop;
    input fec_crc_beat;
    input fec_crc_info;
  endclocking

endinterface
