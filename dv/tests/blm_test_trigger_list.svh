// Trigger and capture tests by name

function automatic blm_test_base make_trigcap_test(string name, virtual blm_tb_if vif);
  case (name)
    "trigger_events": begin
      blm_test_trigger_events test = new(vif);
      return test;
    end
    "trigger_flit_fields": begin
      blm_test_trigger_flit_fields test = new(vif);
      return test;
    end
    "capture_header": begin
      blm_test_capture_header test = new(vif);
      return test;
    end
    "capture_full": begin
      blm_test_capture_full test = new(vif);
      return test;
    end
    "capture_filter": begin
      blm_test_capture_filter test = new(vif);
      return test;
    end
    "capture_reset": begin
      blm_test_capture_reset test = new(vif);
      return test;
    end
    "trigger_txn": begin
      blm_test_trigger_txn test = new(vif, 0);
      return test;
    end
    "trigger_txn_occurrence": begin
      blm_test_trigger_txn test = new(vif, 1);
      return test;
    end
    default: return null;
  endcase
endfunction
