// FEC decoder and CRC checker chain test

module blm_fec_crc_tb;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;
  import blm_fec_dec_tb_pkg::*;
  import blm_fec_crc_tb_pkg::*;

  logic clk = 1'b0;

  always #(ClockPeriod / 2) clk = ~clk;

  blm_fec_dec_if bus (.clk(clk));
  blm_fec_crc_if crc_bus (.clk(clk));

  beat_t     fec_crc_beat;
  fec_info_t fec_crc_info;

  // Connect the units as the top level does
  blm_fec_dec u_fec_dec (
      .clk            (clk),
      .rst_n          (bus.rst_n),
      .flush          (bus.flush),
      .align_fec_ready(bus.align_fec_ready),
      .align_fec_data (bus.align_fec_data),
      .align_fec_ts   (bus.align_fec_ts),
      .fec_align_pop  (bus.fec_align_pop),
      .fec_crc_beat   (fec_crc_beat),
      .fec_crc_info   (fec_crc_info)
  );

  blm_crc_chk u_crc_chk (
      .clk              (clk),
      .rst_n            (bus.rst_n),
      .flush            (bus.flush),
      .fec_crc_beat     (fec_crc_beat),
      .fec_crc_info     (fec_crc_info),
      .crc_down_beat    (crc_bus.crc_down_beat),
      .crc_down_verdict (crc_bus.crc_down_verdict),
      .crc_align_verdict(crc_bus.crc_align_verdict),
      .crc_regs_stat    (crc_bus.crc_regs_stat),
      .crc_event        (crc_bus.crc_event)
  );

  assign bus.fec_crc_beat = fec_crc_beat;
  assign bus.fec_crc_info = fec_crc_info;

  // Stop a run that hangs outside the testbench's own checks
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("watchdog_cycles=%d", limit)) limit = 3_000_000;
    #(limit * ClockPeriod);
    $fatal(1, "watchdog: no end after %0d cycles", limit);
  end

  initial begin
    fec_crc_env  env;
    fec_crc_test test;
    string       name;

    if (!$value$plusargs("test=%s", name)) name = "chain";
    if (name != "chain") $fatal(1, "unknown test %s", name);
    env  = new(bus, crc_bus);
    test = new(env);

    $display("[chain] test %s started", name);
    test.run();
    env.report(name);

    $display("%0d passed, %0d failed", env.checks - env.errors, env.errors);
    if (env.errors != 0) $fatal(1, "%0d of %0d checks failed", env.errors, env.checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
