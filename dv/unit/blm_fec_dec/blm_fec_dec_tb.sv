// FEC decoder unit test

module blm_fec_dec_tb;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;
  import blm_fec_dec_tb_pkg::*;

  logic clk = 1'b0;

  always #(ClockPeriod / 2) clk = ~clk;

  blm_fec_dec_if bus (.clk(clk));

  blm_fec_dec u_dut (
      .clk            (clk),
      .rst_n          (bus.rst_n),
      .flush          (bus.flush),
      .align_fec_ready(bus.align_fec_ready),
      .align_fec_data (bus.align_fec_data),
      .align_fec_ts   (bus.align_fec_ts),
      .fec_align_pop  (bus.fec_align_pop),
      .fec_crc_beat   (bus.fec_crc_beat),
      .fec_crc_info   (bus.fec_crc_info)
  );

  // Stop a run that hangs outside the testbench's own checks
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("watchdog_cycles=%d", limit)) limit = 3_000_000;
    #(limit * ClockPeriod);
    $fatal(1, "watchdog: no end after %0d cycles", limit);
  end

  initial begin
    fec_env env;
    fec_test test;
    fec_single_test single_test;
    fec_vector_test vector_test;
    fec_random_test random_test;
    fec_multi_test multi_test;
    fec_arbitration_test arbitration_test;
    fec_reset_test reset_test;
    fec_flush_test flush_test;
    string name;

    if (!$value$plusargs("test=%s", name)) name = "random";
    env = new(bus);

    // Pick the test
    case (name)
      "single": begin
        single_test = new(env);
        test = single_test;
      end
      "vectors": begin
        vector_test = new(env);
        test = vector_test;
      end
      "random": begin
        random_test = new(env);
        test = random_test;
      end
      "multi": begin
        multi_test = new(env);
        test = multi_test;
      end
      "arbitration": begin
        arbitration_test = new(env);
        test = arbitration_test;
      end
      "reset": begin
        reset_test = new(env, 1'b0);
        test = reset_test;
      end
      "reset_ready": begin
        reset_test = new(env, 1'b1);
        test = reset_test;
      end
      "flush": begin
        flush_test = new(env);
        test = flush_test;
      end
      default: $fatal(1, "unknown test %s", name);
    endcase

    $display("[fec] test %s started", name);
    test.run();
    env.report(name);

    $display("%0d passed, %0d failed", env.checks - env.errors, env.errors);
    if (env.errors != 0) $fatal(1, "%0d of %0d checks failed", env.errors, env.checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
