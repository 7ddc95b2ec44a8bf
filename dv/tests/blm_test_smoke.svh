// Smoke test

class blm_test_smoke extends blm_test_base;

  function new(virtual blm_tb_if vif);
    super.new("smoke", vif);
  endfunction

  virtual function void configure();
    cfg.new_flits = 200;
    max_cycles = 20_000;
  endfunction

  virtual task check();
    for (int d = 0; d < NumDir; d++) begin
      if (env.sb.delivered[d] < cfg.new_flits) begin
        fail($sformatf("dir %0d delivered %0d flits, fewer than the %0d sent", d, env.sb.delivered[d], cfg.new_flits));
      end
      if (env.sb.gap_seqs[d][GAP_LOST] + env.sb.gap_seqs[d][GAP_OVERFLOW] != 0) fail($sformatf("dir %0d shows gaps", d));
    end
  endtask

endclass
