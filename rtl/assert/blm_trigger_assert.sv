// Trigger sequencer checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_trigger_assert
  import blm_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          armed_q,
    input logic          fired_q,
    input logic   [15:0] count_q,
    input logic   [15:0] count_target,
    input logic          trig_host_trigger,
    input event_t        trig_event
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The trigger is a one-cycle pulse that ends the armed state and is logged as an event
  a_pulse :
  assert property (trig_host_trigger |=> !trig_host_trigger)
  else $error("blm_trigger: trigger longer than one cycle");
  a_fire_disarms :
  assert property (trig_host_trigger |-> !armed_q && fired_q)
  else $error("blm_trigger: armed after firing");
  a_event :
  assert property (trig_event.valid == trig_host_trigger &&
                   (!trig_event.valid || trig_event.code == EV_TRIGGER))
  else $error("blm_trigger: trigger event does not follow the trigger");

  // A state's count stays below its target unless software lowered the target under it
  a_count_below :
  assert property (armed_q && $stable(
      count_target
  ) && $past(
      count_q < count_target
  ) |-> count_q < count_target)
  else $error("blm_trigger: count %0d at or above target %0d", count_q, count_target);

endmodule

bind blm_trigger blm_trigger_assert u_trigger_assert (
    .clk              (clk),
    .rst_n            (rst_n),
    .armed_q          (armed_q),
    .fired_q          (fired_q),
    .count_q          (count_q),
    .count_target     (count_target),
    .trig_host_trigger(trig_host_trigger),
    .trig_event       (trig_event)
);
