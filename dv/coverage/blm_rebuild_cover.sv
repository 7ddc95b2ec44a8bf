// Stream rebuilder cover points

module blm_rebuild_cover
  import blm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic                 release_start,
    input logic                 release_active_q,
    input logic [HoldSlots-1:0] slot_bound,
    input seq_t                 expect_q
);

  int unsigned depth_zero;
  int unsigned depth_partial;
  int unsigned depth_full;
  int unsigned depth_beyond;
  int unsigned wrap_in_hold;
  int unsigned reset_hold;
  int unsigned reset_release;
  int unsigned flush_hold;
  int unsigned flush_release;
  int unsigned bound;
  int unsigned waiting;

  initial begin
    depth_zero = 0;
    depth_partial = 0;
    depth_full = 0;
    depth_beyond = 0;
    wrap_in_hold = 0;
    reset_hold = 0;
    reset_release = 0;
    flush_hold = 0;
    flush_release = 0;
  end

  // Count flits held behind the one released, and those waiting beside a release
  assign bound = $countones(slot_bound);
  assign waiting = bound - ((release_active_q && bound != 0) ? 1 : 0);

  // Sort each release by the flits still held
  always @(posedge clk) begin
    if (rst_n && !flush && release_start) begin
      int unsigned depth;
      depth = (bound != 0) ? bound - 1 : 0;
      if (depth == 0) depth_zero++;
      else if (depth < 32) depth_partial++;
      else if (depth == 32) depth_full++;
      else if (depth < HoldWindow) depth_beyond++;
      if (depth != 0 && expect_q == seq_t'(SeqSpace - 1)) wrap_in_hold++;
    end
  end

  // Count resets and flushes that meet a hold or a release
  always @(negedge rst_n) begin
    if (waiting != 0) reset_hold++;
    if (release_active_q) reset_release++;
  end

  always @(posedge clk) begin
    if (rst_n && flush) begin
      if (waiting != 0) flush_hold++;
      if (release_active_q) flush_release++;
    end
  end

  // Print the bins
  final begin
    $display("cover hold_depth_at_release 0 %0d", depth_zero);
    $display("cover hold_depth_at_release 1_to_31 %0d", depth_partial);
    $display("cover hold_depth_at_release 32 %0d", depth_full);
    $display("cover hold_depth_at_release 33_to_%0d %0d", HoldWindow - 1, depth_beyond);
    $display("cover sequence_wrap inside_hold %0d", wrap_in_hold);
    $display("cover reset_and_flush reset_during_hold %0d", reset_hold);
    $display("cover reset_and_flush reset_during_release %0d", reset_release);
    $display("cover reset_and_flush flush_during_hold %0d", flush_hold);
    $display("cover reset_and_flush flush_during_release %0d", flush_release);
  end

endmodule

bind blm_stream_rebuild blm_rebuild_cover u_rebuild_cover (.*);
