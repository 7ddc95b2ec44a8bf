// FEC decoder checks

module blm_fec_dec_assert
  import blm_pkg::*;
#(
    parameter int unsigned SelectCopies = 16
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     flush,
    input logic      [      NumDir-1:0]             align_fec_ready,
    input logic      [      NumDir-1:0]             fec_align_pop,
    input beat_t                                    fec_crc_beat,
    input fec_info_t                                fec_crc_info,
    input logic                                     active_q,
    input logic                                     busy_q,
    input logic                                     grant,
    input dir_t                                     grant_dir,
    input dir_t                                     last_dir_q,
    input logic                                     continuing,
    input dir_t                                     read_dir_q,
    input logic      [SelectCopies-1:0][NumDir-1:0] read_select_q
);

  localparam beat_idx_t LastBeat = beat_idx_t'(BeatsPerFlit - 1);

  // Last beat read to last corrected beat out
  localparam int unsigned Latency = 6;

  // A ready direction is read within one flit of the other and the cycle of the choice
  localparam int unsigned MaxWait = BeatsPerFlit + 1;

  default clocking cb @(posedge clk);
  endclocking

  // The checks read the asynchronous reset only to switch themselves off
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n || $sampled(
      flush
  ));
  /* verilator lint_on SYNCASYNCNET */

  // Known outputs
  a_known_control :
  assert property (!$isunknown({fec_align_pop, fec_crc_beat.valid}))
  else $error("blm_fec_dec: unknown pop or beat valid");

  a_known_beat :
  assert property (fec_crc_beat.valid |-> !$isunknown(fec_crc_beat))
  else $error("blm_fec_dec: unknown bits in a valid beat");

  a_known_info :
  assert property (fec_crc_beat.valid && (fec_crc_beat.idx == '0) |-> !$isunknown(fec_crc_info))
  else $error("blm_fec_dec: unknown flit summary at beat 0");

  // Grant and reads
  a_pop_onehot :
  assert property ($onehot0(fec_align_pop))
  else $error("blm_fec_dec: both directions read at once");

  // Every copy of the read select names the chosen direction
  a_select_copies :
  assert property (read_select_q == {SelectCopies{NumDir'(1) << read_dir_q}})
  else $error("blm_fec_dec: read select copies disagree with direction %0d", read_dir_q);

  a_grant_ready :
  assert property (grant |-> align_fec_ready[grant_dir])
  else $error("blm_fec_dec: grant to direction %0d, which is not ready", grant_dir);

  a_round_robin :
  assert property (!continuing && (&align_fec_ready) |=> read_dir_q != last_dir_q)
  else $error("blm_fec_dec: direction %0d chosen twice while both were ready", read_dir_q);

  a_work_conserving :
  assert property (active_q && !busy_q && (|align_fec_ready) |-> ##[0:1] grant)
  else $error("blm_fec_dec: idle while a flit waits");

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    a_bounded_wait :
    assert property (active_q && align_fec_ready[dir] && !fec_align_pop[dir] |->
        ##[1:MaxWait] fec_align_pop[dir])
    else $error("blm_fec_dec: direction %0d waited more than %0d cycles", dir, MaxWait);

    a_four_pops :
    assert property (grant && (grant_dir == dir_t'(dir)) |=> fec_align_pop[dir] [* 3])
    else $error("blm_fec_dec: reads of direction %0d broken off", dir);
  end

  // Output beats
  a_latency :
  assert property (grant |-> ##(BeatsPerFlit - 1 + Latency)
      fec_crc_beat.valid && (fec_crc_beat.idx == LastBeat))
  else $error("blm_fec_dec: last beat not out %0d cycles after its read", Latency);

  a_beat_order :
  assert property (fec_crc_beat.valid && (fec_crc_beat.idx != LastBeat) |=> fec_crc_beat.valid &&
      (fec_crc_beat.idx == $past(
      fec_crc_beat.idx
  ) + beat_idx_t'(1)) && (fec_crc_beat.dir == $past(
      fec_crc_beat.dir
  )))
  else $error("blm_fec_dec: beats out of order");

  a_beat_start :
  assert property (fec_crc_beat.valid && (fec_crc_beat.idx == '0) |-> $past(
      !fec_crc_beat.valid || (fec_crc_beat.idx == LastBeat)
  ))
  else $error("blm_fec_dec: a flit starts inside another");

  // Summary agrees with itself
  a_info :
  assert property (fec_crc_beat.valid && (fec_crc_beat.idx == '0) |->
      ((fec_crc_info.result == FEC_CLEAN) && (fec_crc_info.symbols == '0)) ||
      ((fec_crc_info.result == FEC_CORRECTED) && (fec_crc_info.symbols != '0)) ||
      ((fec_crc_info.result == FEC_UNCORRECTABLE) && (fec_crc_info.symbols == '0)))
  else
    $error("blm_fec_dec: result %0d with %0d symbols", fec_crc_info.result, fec_crc_info.symbols);

endmodule

bind blm_fec_dec blm_fec_dec_assert #(.SelectCopies(SelectCopies)) u_fec_dec_assert (.*);
