// Aligner cover points

// The monitor reads a few fields of the registered beat and mode
/* verilator lint_off UNUSEDSIGNAL */

module blm_align_cover
  import blm_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  flush,
    input logic  aligned,
    input logic  confirmed,
    input logic  enable_s0,
    input logic  lose,
    input logic  acquire,
    input logic  inside_flit,
    input logic  beat_break,
    input logic  os_beat_s0,
    input logic  data_beat_s0,
    input logic  sod_s0,
    input logic  verdict_break,
    input mode_t mode_s0,
    input mode_t mode_held
);

  int unsigned width_hits[3][2];
  int unsigned rate_hits[3];
  int unsigned loss_os;
  int unsigned loss_marker;
  int unsigned loss_mode;
  int unsigned loss_uncorrectable;
  int unsigned loss_enable;
  int unsigned reset_mid_flit;
  int unsigned flush_mid_flit;

  initial begin
    width_hits = '{default: 0};
    rate_hits = '{default: 0};
    loss_os = 0;
    loss_marker = 0;
    loss_mode = 0;
    loss_uncorrectable = 0;
    loss_enable = 0;
    reset_mid_flit = 0;
    flush_mid_flit = 0;
  end

  // Count acquisitions and losses
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (acquire && mode_s0.width != WIDTH_RSVD && mode_s0.rate != RATE_RSVD) begin
        width_hits[mode_s0.width][mode_s0.reverse]++;
        rate_hits[mode_s0.rate]++;
      end
      if (lose && beat_break && os_beat_s0) loss_os++;
      if (lose && beat_break && data_beat_s0 && sod_s0) loss_marker++;
      if (lose && mode_s0 != mode_held) loss_mode++;
      if (lose && verdict_break && confirmed) loss_uncorrectable++;
      if (aligned && !enable_s0) loss_enable++;
    end
  end

  // Count resets and flushes that cut a flit
  always @(negedge rst_n) begin
    if (inside_flit) reset_mid_flit++;
  end

  always @(posedge clk) begin
    if (rst_n && flush && inside_flit) flush_mid_flit++;
  end

  // Print the bins
  final begin
    string width_names[3] = '{"x1", "x2", "x4"};
    string rate_names[3] = '{"8g", "16g", "24g"};
    for (int w = 0; w < 3; w++) begin
      $display("cover mode_at_acquisition width_%s %0d", width_names[w], width_hits[w][0]);
      $display("cover mode_at_acquisition width_%s_reversed %0d", width_names[w], width_hits[w][1]);
    end
    for (int r = 0; r < 3; r++) begin
      $display("cover mode_at_acquisition rate_%s %0d", rate_names[r], rate_hits[r]);
    end
    $display("cover alignment_loss_cause ordered_set_in_flit %0d", loss_os);
    $display("cover alignment_loss_cause marker_in_flit %0d", loss_marker);
    $display("cover alignment_loss_cause mode_change %0d", loss_mode);
    $display("cover alignment_loss_cause uncorrectable_run %0d", loss_uncorrectable);
    $display("cover alignment_loss_cause enable_cleared %0d", loss_enable);
    $display("cover reset_and_flush reset_mid_flit %0d", reset_mid_flit);
    $display("cover reset_and_flush flush_mid_flit %0d", flush_mid_flit);
  end

endmodule

bind blm_lane_align blm_align_cover u_align_cover (.*);
