// Directed register, reset and design review tests

function automatic blm_test_base make_directed_test(string name, virtual blm_tb_if vif);
  case (name)
    "regs_reset_values": begin
      blm_test_regs_reset_values test = new(vif);
      return test;
    end
    "regs_snapshot": begin
      blm_test_regs_snapshot test = new(vif);
      return test;
    end
    "regs_w1c_race": begin
      blm_test_regs_w1c_race test = new(vif);
      return test;
    end
    "reset_mid_traffic": begin
      blm_test_reset_mid_traffic test = new(vif);
      return test;
    end
    "flush_mid_traffic": begin
      blm_test_flush_mid_traffic test = new(vif);
      return test;
    end
    "mixed_late_flush": begin
      blm_test_mixed_late_flush test = new(vif);
      return test;
    end
    "review_r1_hold32": begin
      blm_test_review_r1_hold32 test = new(vif);
      return test;
    end
    "review_r2_alias": begin
      blm_test_review_r2_alias test = new(vif);
      return test;
    end
    "review_r3_goback": begin
      blm_test_review_r3_goback test = new(vif);
      return test;
    end
    "review_r9_outage": begin
      blm_test_review_r9_outage test = new(vif);
      return test;
    end
    "review_s1_full_hold_release": begin
      blm_test_review_s1_full_hold_release test = new(vif);
      return test;
    end
    "review_s2_short_outage": begin
      blm_test_review_s2_short_outage test = new(vif);
      return test;
    end
    "review_short_outage_acks": begin
      blm_test_review_short_outage_acks test = new(vif);
      return test;
    end
    "review_realign_replay": begin
      blm_test_review_realign_replay test = new(vif);
      return test;
    end
    "review_realign_held": begin
      blm_test_review_realign_held test = new(vif);
      return test;
    end
    "review_late_copies": begin
      blm_test_review_late_copies test = new(vif);
      return test;
    end
    "late_at_gap": begin
      blm_test_late_at_gap test = new(vif);
      return test;
    end
    "model_replay_moves_tracker": begin
      blm_test_model_replay_moves_tracker test = new(vif);
      return test;
    end
    "model_window_during_release": begin
      blm_test_model_window_during_release test = new(vif);
      return test;
    end
    "model_two_copies": begin
      blm_test_model_two_copies test = new(vif);
      return test;
    end
    "model_ack_during_replay": begin
      blm_test_model_ack_during_replay test = new(vif);
      return test;
    end
    "model_retrain": begin
      blm_test_model_retrain test = new(vif);
      return test;
    end
    "model_reverse_unseen": begin
      blm_test_model_reverse_unseen test = new(vif);
      return test;
    end
    "realign_twice": begin
      blm_test_realign_twice test = new(vif);
      return test;
    end
    "bad_burst": begin
      blm_test_bad_burst test = new(vif);
      return test;
    end
    "mixed": begin
      blm_test_mixed test = new(vif);
      return test;
    end
    "match_goback_train": begin
      blm_test_match_goback_train test = new(vif);
      return test;
    end
    "match_unseen_replay": begin
      blm_test_match_unseen_replay test = new(vif);
      return test;
    end
    "match_far_nak": begin
      blm_test_match_far_nak test = new(vif, 0);
      return test;
    end
    "match_content_differs": begin
      blm_test_match_far_nak test = new(vif, 1);
      return test;
    end
    "match_unsent": begin
      blm_test_match_unsent test = new(vif);
      return test;
    end
    "match_nak_unanswered": begin
      blm_test_match_nak_unanswered test = new(vif);
      return test;
    end
    "match_timeout_trains": begin
      blm_test_match_timeout_trains test = new(vif);
      return test;
    end
    "match_wrap": begin
      blm_test_match_wrap test = new(vif);
      return test;
    end
    "match_goback_while_held": begin
      blm_test_match_selective_goback test = new(vif, 0);
      return test;
    end
    "match_selective_then_goback": begin
      blm_test_match_selective_goback test = new(vif, 1);
      return test;
    end
    "match_selective_lost_then_goback": begin
      blm_test_match_selective_goback test = new(vif, 2);
      return test;
    end
    "match_second_goback": begin
      blm_test_match_second_goback test = new(vif);
      return test;
    end
    "event_lost_flit": begin
      blm_test_event_lost_flit test = new(vif);
      return test;
    end
    "event_lost_merge": begin
      blm_test_event_lost_merge test = new(vif);
      return test;
    end
    "event_lost_shared": begin
      blm_test_event_lost_shared test = new(vif);
      return test;
    end
    "trigger_rearm_flood": begin
      blm_test_trigger_rearm_flood test = new(vif);
      return test;
    end
    default: return make_txn_test(name, vif);
  endcase
endfunction
