// Hold buffer bank checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_hold_banks_assert
  import blm_pkg::*;
#(
    localparam int unsigned SlotGroups = HoldSlots / HoldBanks,
    localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1,
    localparam int unsigned SlotW = GroupW + 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      rebuild_banks_write,
    input beat_idx_t                 rebuild_banks_write_idx,
    input logic                      rebuild_banks_meta,
    input logic                      rebuild_banks_read,
    input logic                      rebuild_banks_meta_read,
    input logic      [    SlotW-1:0] rebuild_banks_meta_slot,
    input logic                      meta_bypass,
    input logic                      meta_grant,
    input logic      [HoldBanks-1:0] meta_bank,
    input logic                      banks_rebuild_grant,
    input logic                      pend_valid_q,
    input logic                      pend_meta_q,
    input logic                      pend_write,
    input logic                      write_hi,
    input logic      [    SlotW-1:0] pend_slot_q,
    input logic      [    SlotW-1:0] rebuild_banks_read_slot,
    input beat_idx_t                 rebuild_banks_read_idx,
    input logic      [HoldBanks-1:0] bank_written,
    input logic      [HoldBanks-1:0] bank_read,
    input logic      [HoldBanks-1:0] write_lo_bank,
    input logic      [HoldBanks-1:0] write_hi_bank
);

  localparam int unsigned PendWaitMost = 6;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || $sampled(
      flush
  ));

  // Row 7 is written before the next flit's row 7 arrives, and before it is read
  a_pend_not_lost :
  assert property (rebuild_banks_write && rebuild_banks_write_idx == 2'd3 |-> !pend_valid_q || pend_write);
  a_pend_read_after :
  assert property (banks_rebuild_grant && rebuild_banks_read_idx == 2'd3 |->
                   !pend_valid_q || rebuild_banks_read_slot != pend_slot_q);

  // Row 7 with its time latched gives way to at most three beat reads of its bank in a row, then
  // to the high rows of beats 0 to 2 of an arrival, and goes with its beat 3
  a_pend_write_bound :
  assert property (pend_valid_q && pend_meta_q |-> ##[0:PendWaitMost] pend_write);

  // The high row bus carries one row a cycle
  a_hi_bus_one_row :
  assert property (!(pend_write && write_hi));

  // Each bank takes one access per cycle, and a read never shares a bank with a write
  a_write_banks_apart :
  assert property ((write_lo_bank & write_hi_bank) == '0);
  a_read_apart :
  assert property ((bank_read & bank_written) == '0);
  a_read_count :
  assert property ($countones(
      bank_read
  ) == (banks_rebuild_grant ? 2 : 0) + ((meta_grant && !meta_bypass) ? 1 : 0));
  a_meta_row_apart :
  assert property (meta_grant && !meta_bypass && banks_rebuild_grant |->
                   (bank_read & meta_bank) == meta_bank && $countones(
      bank_read
  ) == 3);
  a_grant_asked :
  assert property (banks_rebuild_grant |-> rebuild_banks_read);
  a_meta_grant_asked :
  assert property (meta_grant |-> rebuild_banks_meta_read);

  c_pend_waits :
  cover property (pend_valid_q && pend_meta_q && !pend_write);
  c_pend_yields :
  cover property (pend_valid_q && pend_meta_q && !pend_write && !write_hi && rebuild_banks_read);
  c_meta_bypass :
  cover property (meta_grant && meta_bypass);
  c_meta_beside_beat :
  cover property (meta_grant && !meta_bypass && banks_rebuild_grant);
  c_read_blocked :
  cover property (rebuild_banks_read && !banks_rebuild_grant);

endmodule

bind blm_hold_banks blm_hold_banks_assert u_hold_banks_assert (.*);
