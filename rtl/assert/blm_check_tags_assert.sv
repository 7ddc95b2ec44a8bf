// Outstanding-read table checks

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_check_tags_assert
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear,
    input logic        [TagBanks-1:0]      access_valid,
    input logic        [TagBanks-1:0]      access_cpl,
    input logic                            timer_taken,
    input logic        [TagBanks-1:0]      service_reserve,
    input logic                            timer_full,
    input late_event_t                     timer_event,
    input logic        [TagBanks-1:0]      access_timeout_s1,
    input logic        [TagBanks-1:0]      access_defer_s1,
    input logic        [TagBanks-1:0]      service_valid_s1,
    input logic        [TagBanks-1:0]      service_valid_s2,
    input logic        [         2:0]      queue_count,
    input logic        [         2:0]      push_accepted,
    input logic                            queue_pop,
    input logic                            sweep_room,
    input logic        [TagBanks-1:0]      sweep_found,
    input logic                            sweep_hold,
    input logic                            aging,
    input logic        [         8:0]      unverifiable_pending,
    input logic        [         4:0]      found_pending,
    input logic        [TagBanks-1:0]      found_valid,
    input logic        [TagBanks-1:0][2:0] found_age,
    input logic        [TagBanks-1:0]      sweep_expired,
    input logic        [TagBanks-1:0]      sweep_same
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A bank that the table reserved stays free of accesses in the next cycle
  a_reserved_bank_free :
  assert property (!$past(clear) |-> ($past(service_reserve) & access_valid) == '0);

  // A full table takes no access in the next cycle
  a_full_holds_accesses :
  assert property (!$past(clear) && $past(timer_full) |-> access_valid == '0);

  // Every timeout that is found has a place in the queue
  a_queue_room :
  assert property (!clear |-> 4'(queue_count) + 4'(push_accepted) - 4'(queue_pop) <= 4'd4);

  // The sweep never waits for room that its own table's accesses could keep taking
  a_sweep_waits_alone :
  assert property (!clear && sweep_found != '0 && !sweep_room |=> access_valid == '0);

  for (genvar bank = 0; bank < TagBanks; bank++) begin : g_bank
    // One read-out per bank and cycle
    a_one_read_out :
    assert property (!(access_timeout_s1[bank] && service_valid_s2[bank]));

    a_write_or_service :
    assert property (!(access_defer_s1[bank] && service_valid_s1[bank]));

    // The sweep frees a read before it is six ticks old, or 3-bit ages would wrap
    a_age_in_window :
    assert property (access_valid[bank] && found_valid[bank] && aging |-> found_age[bank] <= 3'd5);

    c_sweep_meets_access :
    cover property (sweep_expired[bank] && sweep_same[bank]);
  end

  // The checker applies nothing in the cycle of a flush
  a_clear_alone :
  assert property (clear |-> access_valid == '0);

  a_queue_depth :
  assert property (queue_count <= 3'd4);

  // Counts waiting for their pulses never wrap
  a_pending_room :
  assert property (unverifiable_pending < 9'd508 && found_pending < 5'd28);

  a_event_valid :
  assert property (timer_event.valid == (queue_count != '0));

  c_sweep_hold :
  cover property (sweep_hold);

  c_defer :
  cover property (access_defer_s1 != '0);

  c_queue_full :
  cover property (queue_count == 3'd4 && !timer_taken);

  c_sweep_waits_room :
  cover property (sweep_found != '0 && !sweep_room);

endmodule

bind blm_check_tags blm_check_tags_assert u_check_tags_assert (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .access_valid(access_valid),
    .access_cpl(access_cpl),
    .timer_taken(timer_taken),
    .service_reserve(service_reserve),
    .timer_full(timer_full),
    .timer_event(timer_event),
    .access_timeout_s1({
      access_s1_q[3].timeout, access_s1_q[2].timeout, access_s1_q[1].timeout, access_s1_q[0].timeout
    }),
    .access_defer_s1({
      access_s1_q[3].defer, access_s1_q[2].defer, access_s1_q[1].defer, access_s1_q[0].defer
    }),
    .service_valid_s1(service_s1_q.valid),
    .service_valid_s2(service_s2_q.valid),
    .queue_count(queue_count_q),
    .push_accepted(push_accepted),
    .queue_pop(queue_pop),
    .sweep_room(sweep_room),
    .sweep_found(sweep_found & {TagBanks{tag_en}}),
    .sweep_hold(sweep_hold),
    .aging(aging),
    .unverifiable_pending(unverifiable_pending_q),
    .found_pending(found_pending_q),
    .found_valid(found_valid),
    .found_age(found_age),
    .sweep_expired(sweep_expired),
    .sweep_same(sweep_same)
);
