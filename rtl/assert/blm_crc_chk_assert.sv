// CRC checker checks

module blm_crc_chk_assert
  import blm_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input beat_t                       fec_crc_beat,
    input fec_info_t                   fec_crc_info,
    input beat_t                       crc_down_beat,
    input verdict_t                    crc_down_verdict,
    input align_verdict_t [NumDir-1:0] crc_align_verdict,
    input crc_stat_t      [NumDir-1:0] crc_regs_stat,
    input event_t                      crc_event
);

  localparam beat_idx_t LastBeat = beat_idx_t'(BeatsPerFlit - 1);

  // Beat 3 on the output to its verdict
  localparam int unsigned VerdictDelay = 2;

  default clocking cb @(posedge clk);
  endclocking

  // The checks read the asynchronous reset only to switch themselves off
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n || $sampled(flush));
  /* verilator lint_on SYNCASYNCNET */

  // Known inputs and outputs
  a_known_control :
  assert property (!$isunknown(
      {
        crc_down_beat.valid,
        crc_down_verdict.valid,
        crc_event.valid,
        crc_align_verdict,
        crc_regs_stat
      }
  ))
  else $error("blm_crc_chk: unknown valid, feedback or statistics");

  a_known_beat :
  assert property (fec_crc_beat.valid |-> !$isunknown(fec_crc_beat))
  else $error("blm_crc_chk: unknown bits in a valid beat");

  a_known_info :
  assert property (fec_crc_beat.valid && (fec_crc_beat.idx == '0) |-> !$isunknown(fec_crc_info))
  else $error("blm_crc_chk: unknown flit summary at beat 0");

  a_known_verdict :
  assert property (crc_down_verdict.valid |-> !$isunknown(crc_down_verdict))
  else $error("blm_crc_chk: unknown bits in a verdict");

  a_known_event :
  assert property (crc_event.valid |-> !$isunknown(crc_event))
  else $error("blm_crc_chk: unknown bits in an event");

  // Incoming beats
  a_beat_order :
  assert property (fec_crc_beat.valid && (fec_crc_beat.idx != LastBeat) |=> fec_crc_beat.valid &&
      (fec_crc_beat.idx == $past(
      fec_crc_beat.idx
  ) + beat_idx_t'(1)) && (fec_crc_beat.dir == $past(
      fec_crc_beat.dir
  )))
  else $error("blm_crc_chk: input beats out of order");

  // Beats pass on with no delay
  a_pass_through :
  assert property (crc_down_beat === fec_crc_beat)
  else $error("blm_crc_chk: outgoing beat differs from the incoming one");

  // One verdict per flit, a fixed time after its last beat
  a_verdict_follows :
  assert property (crc_down_beat.valid && (crc_down_beat.idx == LastBeat) |->
      ##VerdictDelay crc_down_verdict.valid &&
      (crc_down_verdict.dir == $past(
      crc_down_beat.dir, VerdictDelay
  )))
  else $error("blm_crc_chk: no verdict %0d cycles after beat 3", VerdictDelay);

  a_verdict_cause :
  assert property (crc_down_verdict.valid |-> $past(
      crc_down_beat.valid && (crc_down_beat.idx == LastBeat), VerdictDelay
  ))
  else $error("blm_crc_chk: verdict without a flit");

  a_status :
  assert property (crc_down_verdict.valid |-> crc_down_verdict.status inside {FLIT_CLEAN,
      FLIT_CORRECTED, FLIT_UNCORRECTABLE, FLIT_MISCORRECTED, FLIT_CRC_ERROR})
  else $error("blm_crc_chk: status code %0d", crc_down_verdict.status);

  // Feedback and statistics follow the verdict
  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    logic       mine;
    logic [4:0] pulses;

    assign mine = crc_down_verdict.valid && (crc_down_verdict.dir == dir_t'(dir));
    assign pulses = {
      crc_regs_stat[dir].clean,
      crc_regs_stat[dir].corrected,
      crc_regs_stat[dir].uncorrectable,
      crc_regs_stat[dir].miscorrected,
      crc_regs_stat[dir].crc_error
    };

    a_align_valid :
    assert property (crc_align_verdict[dir].valid == mine)
    else $error("blm_crc_chk: feedback to direction %0d without its verdict", dir);

    a_align_kind :
    assert property (mine |-> (crc_align_verdict[dir].good == is_good(
        crc_down_verdict.status
    )) && (crc_align_verdict[dir].uncorrectable == (crc_down_verdict.status == FLIT_UNCORRECTABLE)))
    else $error("blm_crc_chk: feedback to direction %0d disagrees with the status", dir);

    a_one_pulse :
    assert property (mine |-> $onehot(pulses))
    else $error("blm_crc_chk: %0d status pulses for direction %0d", $countones(pulses), dir);

    a_no_pulse :
    assert property (!mine |-> (pulses == '0) && (crc_regs_stat[dir].symbols == '0))
    else $error("blm_crc_chk: statistics for direction %0d without a verdict", dir);
  end

  // An event for exactly the flits that are not good
  a_event :
  assert property (crc_event.valid == (crc_down_verdict.valid && !is_good(crc_down_verdict.status)))
  else $error("blm_crc_chk: event does not match the verdict");

  a_event_fields :
  assert property (crc_event.valid |-> (crc_event.dir == crc_down_verdict.dir) &&
      (crc_event.ts == crc_down_verdict.ts) && (crc_event.count == 8'd1) &&
      (crc_event.seq == seq_t'(crc_down_verdict.hdr.seq)) &&
      (crc_event.code inside {EV_FLIT_UNCORRECTABLE, EV_FLIT_MISCORRECTED, EV_FLIT_CRC_ERROR}))
  else $error("blm_crc_chk: event fields do not match the verdict");

endmodule

bind blm_crc_chk blm_crc_chk_assert u_crc_chk_assert (.*);
