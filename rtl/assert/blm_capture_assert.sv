// Capture ring checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_capture_assert
  import blm_pkg::*;
#(
    parameter  int unsigned Spares = 4,
    parameter  int unsigned Tails  = 3,
    localparam int unsigned SpareW = $clog2(Spares),
    localparam int unsigned TailW  = $clog2(Tails)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input flit_rec_t [NumDir-1:0] match_rec,
    input logic                   beat_head,
    input logic                   beat_tail,
    input logic      [  SpareW:0] spare_read_q,
    input logic      [  SpareW:0] spare_alloc_q,
    input logic      [   TailW:0] tail_write_ptr_q,
    input logic      [   TailW:0] tail_read_ptr_q,
    input logic                   tail_pop,
    input logic                   meta_valid_q,
    input logic                   window_read,
    input logic                   low_we,
    input logic                   high_we,
    input logic                   armed_q,
    input logic                   taking_q,
    input logic                   full_q,
    input logic      [       2:0] write_pos_low,
    input logic                   cap_regs_stopped
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [SpareW:0] spares_in_flight;
  logic [ TailW:0] tails_held;

  assign spares_in_flight = spare_alloc_q - spare_read_q;
  assign tails_held = (tail_write_ptr_q[TailW] == tail_read_ptr_q[TailW]) ?
      tail_write_ptr_q - tail_read_ptr_q :
      (TailW + 1)'(Tails) - tail_read_ptr_q[TailW-1:0] + tail_write_ptr_q[TailW-1:0];

  // The two matchers never present a record in the same cycle, and hold zero between records
  a_one_record :
  assert property (!(match_rec[0].valid && match_rec[1].valid))
  else $error("blm_capture: records of both directions in one cycle");
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    a_zero_idle :
    assert property (!match_rec[dir].valid |-> match_rec[dir] == '0)
    else $error("blm_capture: direction %0d record not zero between pulses", dir);
  end

  // Every record pairs with a flit whose beat 0 was seen, and the spares cover every flit in flight
  a_record_paired :
  assert property (!flush && (match_rec[0].valid || match_rec[1].valid) |-> spares_in_flight != '0)
  else $error("blm_capture: record with no flit in flight");
  a_spare_free :
  assert property (beat_head |-> spares_in_flight < (SpareW + 1)'(Spares))
  else $error("blm_capture: beat 0 finds no spare slot");

  // The tails and the held metadata are served before they are needed again
  a_tail_free :
  assert property (!flush && beat_tail |-> tails_held < (TailW + 1)'(Tails) || tail_pop)
  else $error("blm_capture: beat 3 finds the tail store full");
  a_meta_served :
  assert property (!flush && (match_rec[0].valid || match_rec[1].valid) |-> !meta_valid_q || tail_pop)
  else $error("blm_capture: record arrives before the previous tail was written");

  // Window reads only meet an idle ring, and the ring is written only while armed
  a_window_alone :
  assert property (window_read |-> !low_we && !high_we)
  else $error("blm_capture: window read and ring write in one cycle");
  a_write_armed :
  assert property (low_we || high_we |-> armed_q)
  else $error("blm_capture: ring written while not armed");
  a_taking_armed :
  assert property (taking_q |-> armed_q);

  // Full records start on a slot, and the stop pulse lasts one cycle
  a_full_aligned :
  assert property (full_q |-> write_pos_low == '0);
  a_stop_pulse :
  assert property (cap_regs_stopped |=> !cap_regs_stopped);

endmodule

bind blm_capture blm_capture_assert #(
    .Spares(Spares),
    .Tails (Tails)
) u_capture_assert (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .match_rec       (match_rec),
    .beat_head       (beat_head),
    .beat_tail       (beat_tail),
    .spare_read_q    (spare_read_q),
    .spare_alloc_q   (spare_alloc_q),
    .tail_write_ptr_q(tail_write_ptr_q),
    .tail_read_ptr_q (tail_read_ptr_q),
    .tail_pop        (tail_pop),
    .meta_valid_q    (meta_valid_q),
    .window_read     (window_read),
    .low_we          (low_we),
    .high_we         (high_we),
    .armed_q         (armed_q),
    .taking_q        (taking_q),
    .full_q          (full_q),
    .write_pos_low   (write_pos_q[2:0]),
    .cap_regs_stopped(cap_regs_stopped)
);
