// Link monitor top-level tests

package blm_tests_pkg;

  import blm_pkg::*;
  import blm_tb_pkg::*;

  `include "blm_test_base.svh"
  `include "blm_test_smoke.svh"
  `include "blm_test_throughput.svh"
  `include "blm_test_correction.svh"
  `include "blm_test_latency.svh"
  `include "blm_test_modes.svh"
  `include "blm_test_replay.svh"
  `include "blm_test_reset.svh"
  `include "blm_test_directed_base.svh"
  `include "blm_test_regs.svh"
  `include "blm_test_reset_traffic.svh"
  `include "blm_test_review.svh"
  `include "blm_test_late_gap.svh"
  `include "blm_test_model_cases.svh"
  `include "blm_test_realign_twice.svh"
  `include "blm_test_bad_burst.svh"
  `include "blm_test_replay_cases.svh"
  `include "blm_test_mixed.svh"
  `include "blm_test_txn.svh"
  `include "blm_test_flush_doubt.svh"
  `include "blm_test_event_lost_merge.svh"
  `include "blm_test_trigger_base.svh"
  `include "blm_test_capture.svh"
  `include "blm_test_trigger.svh"
  `include "blm_test_trigger_list.svh"
  `include "blm_test_event_lost.svh"
  `include "blm_test_event_lost_shared.svh"
  `include "blm_test_trigger_rearm.svh"
  `include "blm_test_directed_list.svh"
  `include "blm_test_cover.svh"
  `include "blm_test_coverage.svh"
  `include "blm_test_order.svh"
  `include "blm_test_review_order.svh"
  `include "blm_test_soak_cases.svh"
  `include "blm_test_config.svh"
  `include "blm_test_align_cases.svh"
  `include "blm_test_link_limits.svh"
  `include "blm_test_txn_cases.svh"
  `include "blm_test_trigcap_cases.svh"
  `include "blm_test_config_list.svh"
  `include "blm_test_coalesce.svh"
  `include "blm_test_hold_room.svh"
  `include "blm_test_room_load.svh"
  `include "blm_test_gap_time.svh"
  `include "blm_test_goback_end.svh"
  `include "blm_test_room_owed.svh"
  `include "blm_test_flush_groups.svh"
  `include "blm_test_gap_declare.svh"

  function automatic blm_test_base make_test(string name, virtual blm_tb_if vif);
    case (name)
      "smoke": begin
        blm_test_smoke test = new(vif);
        return test;
      end
      "throughput": begin
        blm_test_throughput test = new(vif);
        return test;
      end
      "correction": begin
        blm_test_correction test = new(vif);
        return test;
      end
      "latency": begin
        blm_test_latency test = new(vif);
        return test;
      end
      "modes": begin
        blm_test_modes test = new(vif);
        return test;
      end
      "replay": begin
        blm_test_replay test = new(vif);
        return test;
      end
      "reset": begin
        blm_test_reset test = new(vif);
        return test;
      end
      default: begin
        blm_test_base test = make_trigcap_test(name, vif);
        if (test == null) test = make_cover_test(name, vif);
        if (test == null) test = make_coverage_test(name, vif);
        if (test == null) test = make_order_test(name, vif);
        if (test == null) test = make_review_order_test(name, vif);
        if (test == null) test = make_soak_test(name, vif);
        if (test == null) test = make_config_test(name, vif);
        if (test == null) test = make_flush_doubt_test(name, vif);
        if (test == null) test = make_coalesce_test(name, vif);
        if (test == null) test = make_hold_room_test(name, vif);
        if (test == null) test = make_room_load_test(name, vif);
        if (test == null) test = make_gap_time_test(name, vif);
        if (test == null) test = make_goback_end_test(name, vif);
        if (test == null) test = make_room_owed_test(name, vif);
        if (test == null) test = make_flush_groups_test(name, vif);
        if (test == null) test = make_gap_declare_test(name, vif);
        return test != null ? test : make_directed_test(name, vif);
      end
    endcase
  endfunction

endpackage
