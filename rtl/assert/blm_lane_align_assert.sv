// Lane aligner checks

module blm_lane_align_assert
  import blm_pkg::*;
#(
    parameter dir_t        Dir       = 1'b0,
    parameter int unsigned FifoSlots = 2,
    parameter int unsigned FifoRows  = 8,
    parameter int unsigned RowIndexW = 2,
    parameter int unsigned InFlightW = 5
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          verdict_valid,
    input logic                          align_fec_ready,
    input beat_data_t                    align_fec_data,
    input ts_t                           align_fec_ts,
    input logic                          fec_align_pop,
    input align_status_t                 align_regs_status,
    input align_stat_t                   align_regs_stat,
    input event_t                        align_event,
    input logic          [FifoSlots-1:0] slot_full,
    input logic                          rd_slot,
    input logic          [RowIndexW-1:0] rd_beat,
    input logic                          wr_slot,
    input logic          [ FifoRows-1:0] read_select,
    input logic          [InFlightW-1:0] in_flight,
    input logic          [InFlightW-1:0] stale
);

  // Decoder service bound and how long a late grant may still explain an overflow
  localparam int unsigned ServiceCycles = 8;
  localparam int unsigned LateWindow = 64;
  localparam int unsigned WaitW = $clog2(ServiceCycles + 1);
  localparam int unsigned WindowW = $clog2(LateWindow + 1);

  logic               grant;
  logic               completion;
  logic [  WaitW-1:0] ready_wait;
  logic [WindowW-1:0] since_late;

  default clocking cb @(posedge clk);
  endclocking

  // The checks read the asynchronous reset only to switch themselves off
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n || $sampled(flush));
  /* verilator lint_on SYNCASYNCNET */

  assign grant = fec_align_pop && rd_beat == '0;
  assign completion = align_regs_stat.flit || align_regs_stat.overflow;

  // Decoder handshake
  a_grant_needs_ready :
  assert property (grant |-> align_fec_ready)
  else $error("grant without a whole flit");

  a_burst_unbroken :
  assert property (rd_beat != '0 |-> fec_align_pop)
  else $error("pop burst broken at beat %0d", rd_beat);

  a_pop_needs_flit :
  assert property (fec_align_pop |-> slot_full[rd_slot])
  else $error("pop of an empty slot");

  a_ready_data_known :
  assert property (align_fec_ready |-> !$isunknown({align_fec_data, align_fec_ts}))
  else $error("head flit holds unknown bits");

  // FIFO invariants
  a_fifo_order :
  assert property (slot_full[~rd_slot] |-> slot_full[rd_slot])
  else $error("second slot full ahead of the head slot");

  a_partial_head :
  assert property (rd_beat != '0 |-> slot_full[rd_slot])
  else $error("head slot emptied in mid-flit");

  a_write_slot :
  assert property ((slot_full[0] ^ slot_full[1]) == (wr_slot != rd_slot))
  else $error("write slot %0d out of step with head %0d", wr_slot, rd_slot);

  a_read_select :
  assert property (read_select == FifoRows'(1) << {rd_slot, rd_beat})
  else $error("read select %b out of step with the head pointer", read_select);

  // Verdict bookkeeping
  a_verdict_expected :
  assert property (verdict_valid |-> in_flight != '0)
  else $error("verdict with no flit in flight");

  a_in_flight_room :
  assert property (in_flight != '1)
  else $error("in-flight count saturated");

  a_stale_bound :
  assert property (stale <= in_flight)
  else $error("%0d stale verdicts against %0d in flight", stale, in_flight);

  // Status
  a_confirmed_aligned :
  assert property (align_regs_status.confirmed |-> align_regs_status.aligned)
  else $error("confirmed while unaligned");

  a_width_legal :
  assert property (align_regs_status.aligned |-> align_regs_status.mode.width != WIDTH_RSVD)
  else $error("aligned with a reserved width");

  a_mode_on_acquire :
  assert property (!$stable(align_regs_status.mode) && !$past(flush) |-> align_regs_stat.acquired)
  else $error("sampled mode changed without an acquisition");

  a_acquired_aligned :
  assert property (align_regs_stat.acquired |-> align_regs_status.aligned)
  else $error("acquisition left the aligner unaligned");

  a_lost_was_aligned :
  assert property (align_regs_stat.lost |-> $past(align_regs_status.aligned))
  else $error("loss while unaligned");

  // Statistics and events
  a_lost_event :
  assert property (align_regs_stat.lost |-> align_event.valid && align_event.code == EV_ALIGN_LOST)
  else $error("loss without its event");

  a_acquired_event :
  assert property (align_regs_stat.acquired && !align_regs_stat.lost |->
      align_event.valid && align_event.code == EV_ALIGN_ACQUIRED)
  else $error("acquisition without its event");

  a_event_fields :
  assert property (align_event.valid |->
      align_event.dir == Dir && align_event.seq == '0 && align_event.count != '0 &&
      align_event.code inside {EV_ALIGN_LOST, EV_ALIGN_ACQUIRED, EV_GEARBOX_OVERFLOW})
  else $error("malformed event code %0h", align_event.code);

  a_flit_or_overflow :
  assert property (!(align_regs_stat.flit && align_regs_stat.overflow))
  else $error("flit both stored and dropped");

  a_flit_spacing :
  assert property (completion |=> !completion [* ServiceCycles - 1])
  else $error("two flits completed within %0d cycles", ServiceCycles);

  a_event_known :
  assert property (align_event.valid |-> !$isunknown(align_event))
  else $error("event with unknown fields");

  a_outputs_known :
  assert property (!$isunknown(
      {align_fec_ready, align_regs_status, align_regs_stat, align_event.valid}
  ))
  else $error("unknown control output");

  // Track decoder service; an overflow needs a late grant within the window before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait <= '0;
      since_late <= WindowW'(LateWindow);
    end else if (flush) begin
      ready_wait <= '0;
      since_late <= WindowW'(LateWindow);
    end else begin
      if (align_fec_ready && !grant) begin
        if (ready_wait != WaitW'(ServiceCycles)) begin
          ready_wait <= ready_wait + 1'b1;
        end
      end else begin
        ready_wait <= '0;
      end

      if (ready_wait == WaitW'(ServiceCycles)) begin
        since_late <= '0;
      end else if (since_late != WindowW'(LateWindow)) begin
        since_late <= since_late + 1'b1;
      end
    end
  end

  a_no_overflow_when_served :
  assert property (align_regs_stat.overflow |-> since_late != WindowW'(LateWindow))
  else $error("gearbox overflow although the decoder served in time");

  // Coverage
  c_overflow :
  cover property (align_regs_stat.overflow);

  c_confirmed :
  cover property (align_regs_status.confirmed);

  c_lost_and_acquired :
  cover property (align_regs_stat.lost && align_regs_stat.acquired);

  c_both_slots_full :
  cover property (slot_full == '1);

endmodule

bind blm_lane_align blm_lane_align_assert #(
    .Dir      (Dir),
    .FifoSlots(FifoSlots),
    .FifoRows (FifoRows),
    .RowIndexW(RowIndexW),
    .InFlightW(InFlightW)
) u_lane_align_assert (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .verdict_valid    (verdict_s0.valid),
    .align_fec_ready  (align_fec_ready),
    .align_fec_data   (align_fec_data),
    .align_fec_ts     (align_fec_ts),
    .fec_align_pop    (fec_align_pop),
    .align_regs_status(align_regs_status),
    .align_regs_stat  (align_regs_stat),
    .align_event      (align_event),
    .slot_full        (slot_full),
    .rd_slot          (rd_slot),
    .rd_beat          (rd_beat),
    .wr_slot          (wr_slot),
    .read_select      (read_select),
    .in_flight        (in_flight),
    .stale            (stale)
);
