// Configuration, alignment, link, transaction and trigger case tests

function automatic blm_test_base make_config_test(string name, virtual blm_tb_if vif);
  case (name)
    "seq_en_off": begin
      blm_test_seq_en_off test = new(vif);
      return test;
    end
    "check_en_off": begin
      blm_test_check_en_off test = new(vif);
      return test;
    end
    "reseed_cfg": begin
      blm_test_reseed_cfg test = new(vif);
      return test;
    end
    "uncorr_limit": begin
      blm_test_uncorr_limit test = new(vif);
      return test;
    end
    "mode_pins": begin
      blm_test_mode_pins test = new(vif);
      return test;
    end
    "nak_timeout_change": begin
      blm_test_nak_timeout_change test = new(vif);
      return test;
    end
    "cpl_tick_round": begin
      blm_test_cpl_tick_round test = new(vif);
      return test;
    end
    "cpl_tick_zero": begin
      blm_test_cpl_tick_zero test = new(vif);
      return test;
    end
    "regs_actions": begin
      blm_test_regs_actions test = new(vif);
      return test;
    end
    "unconfirmed_loss": begin
      blm_test_unconfirmed_loss test = new(vif);
      return test;
    end
    "late_window": begin
      blm_test_late_window test = new(vif);
      return test;
    end
    "width_reserved": begin
      blm_test_width_reserved test = new(vif);
      return test;
    end
    "reset_access": begin
      blm_test_reset_access test = new(vif);
      return test;
    end
    "flush_keeps": begin
      blm_test_flush_keeps test = new(vif);
      return test;
    end
    "uncorr_run_break": begin
      blm_test_uncorr_run_break test = new(vif);
      return test;
    end
    "invalid_flags": begin
      blm_test_invalid_flags test = new(vif);
      return test;
    end
    "disable_status_mode": begin
      blm_test_disable_status_mode test = new(vif);
      return test;
    end
    "flush_config": begin
      blm_test_flush_config test = new(vif);
      return test;
    end
    "flush_status_mode": begin
      blm_test_flush_status_mode test = new(vif);
      return test;
    end
    "long_outage": begin
      blm_test_long_outage test = new(vif);
      return test;
    end
    "txn_fill": begin
      blm_test_txn_fill test = new(vif);
      return test;
    end
    "unsent_boundary": begin
      blm_test_unsent_boundary test = new(vif);
      return test;
    end
    "framing_skip": begin
      blm_test_framing_skip test = new(vif);
      return test;
    end
    "idle_seq": begin
      blm_test_idle_seq test = new(vif);
      return test;
    end
    "capture_filter_change": begin
      blm_test_capture_filter_change test = new(vif);
      return test;
    end
    "trigger_never": begin
      blm_test_trigger_never test = new(vif);
      return test;
    end
    "flush_sod_beat": begin
      blm_test_flush_sod_beat test = new(vif);
      return test;
    end
    "sod_aligned": begin
      blm_test_sod_aligned test = new(vif);
      return test;
    end
    "nak_repeat": begin
      blm_test_nak_repeat test = new(vif);
      return test;
    end
    "flush_nak_timer": begin
      blm_test_flush_nak_timer test = new(vif);
      return test;
    end
    "flush_read_timer": begin
      blm_test_flush_read_timer test = new(vif);
      return test;
    end
    "nak_retire": begin
      blm_test_nak_retire test = new(vif);
      return test;
    end
    "miscorrected_seq": begin
      blm_test_miscorrected_seq test = new(vif);
      return test;
    end
    "doubt_edge": begin
      blm_test_doubt_edge test = new(vif);
      return test;
    end
    "requester_fold": begin
      blm_test_requester_fold test = new(vif);
      return test;
    end
    "trigger_on_trigger": begin
      blm_test_trigger_on_trigger test = new(vif);
      return test;
    end
    "ack_unsent_seq_off": begin
      blm_test_ack_unsent_seq_off test = new(vif);
      return test;
    end
    default: return null;
  endcase
endfunction
