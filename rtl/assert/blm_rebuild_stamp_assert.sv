// Gap declaration time checks

// Checkers look at a few fields of the entries and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_rebuild_stamp_assert
  import blm_pkg::*;
#(
    localparam int unsigned StampW = 15,
    localparam int unsigned Depth = HoldSlots + 6,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PlaceW = SeqW - 1
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  flush,
    input logic                                                  rebuild_stamp_seed,
    input logic                                                  rebuild_stamp_realign,
    input logic                                                  rebuild_stamp_declare,
    input logic                                                  rebuild_stamp_jump,
    input logic                                                  rebuild_stamp_run_cut,
    input logic        [Depth-1:0][PlaceW+StampW-1:0]            entry_q,
    input logic        [CountW-1:0]                              count_q,
    input logic        [CountW-1:0]                              tail,
    input logic        [PlaceW-1:0]                              expect_place,
    input logic        [PlaceW-1:0]                              jump_ahead,
    input logic                                                  continues,
    input logic                                                  push,
    input logic                                                  push_q,
    input logic                                                  restart,
    input logic                                                  pop,
    input logic                                                  run_start,
    input logic                                                  cut_q,
    input logic                                                  clearing
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The queue holds one entry per held flit that starts a run after it, and a few more, so a
  // decision always finds room
  a_stamp_room :
  assert property (push_q && !restart && !clearing |-> tail < CountW'(Depth));

  // Every run starts inside the positions of a queued or staged decision
  a_stamp_cover :
  assert property (run_start && !cut_q && !clearing |-> restart || count_q != '0 || push);

  // A jump passes at most one queued decision
  a_stamp_jump :
  assert property (rebuild_stamp_jump && pop && count_q >= CountW'(3) && !clearing |->
                   PlaceW'(entry_q[2][PlaceW+StampW-1:StampW] - expect_place) > jump_ahead);

  c_stamp_merge :
  cover property (rebuild_stamp_declare && continues);
  c_stamp_restart :
  cover property (restart && count_q != '0);
  c_stamp_deep :
  cover property (count_q >= CountW'(4));
  c_stamp_cut :
  cover property (rebuild_stamp_run_cut);
  c_stamp_jump_pop :
  cover property (rebuild_stamp_jump && pop);

endmodule

bind blm_rebuild_stamp blm_rebuild_stamp_assert u_rebuild_stamp_assert (.*);
