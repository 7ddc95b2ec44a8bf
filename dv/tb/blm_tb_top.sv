// Link monitor testbench top

`timescale 1ns / 1ps

module blm_tb_top;
  import blm_pkg::*;
  import blm_tb_pkg::*;
  import blm_tests_pkg::*;

  logic clk;
  longint unsigned cycles;

  blm_tb_if tb_if (.clk(clk));

  // Clock near 425 MHz
  initial begin
    clk = 1'b0;
    forever #1.176 clk = ~clk;
  end

  blm_lmon u_dut (
      .clk              (clk),
      .rst_n            (tb_if.rst_n),
      .pcs_lmon_valid   (tb_if.pcs_lmon_valid),
      .pcs_lmon_os      (tb_if.pcs_lmon_os),
      .pcs_lmon_sod     (tb_if.pcs_lmon_sod),
      .pcs_lmon_data    (tb_if.pcs_lmon_data),
      .pcs_lmon_width   (tb_if.pcs_lmon_width),
      .pcs_lmon_reverse (tb_if.pcs_lmon_reverse),
      .pcs_lmon_rate    (tb_if.pcs_lmon_rate),
      .psel             (tb_if.psel),
      .penable          (tb_if.penable),
      .pwrite           (tb_if.pwrite),
      .paddr            (tb_if.paddr),
      .pwdata           (tb_if.pwdata),
      .pstrb            (tb_if.pstrb),
      .pprot            (tb_if.pprot),
      .prdata           (tb_if.prdata),
      .pready           (tb_if.pready),
      .pslverr          (tb_if.pslverr),
      .lmon_host_irq    (tb_if.lmon_host_irq),
      .lmon_host_stream (tb_if.lmon_host_stream),
      .lmon_host_event  (tb_if.lmon_host_event),
      .lmon_host_replay (tb_if.lmon_host_replay),
      .lmon_host_trigger(tb_if.lmon_host_trigger)
  );

  // Stop a hung test
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (tb_if.watchdog_cycles != 0 && cycles > tb_if.watchdog_cycles) begin
        $fatal(1, "watchdog: no end after %0d cycles", cycles);
      end
    end
  end

  // Run the test named by +test=NAME
  initial begin
    string name;
    blm_test_base test;

    if (!$value$plusargs("test=%s", name)) begin
      $fatal(1, "no +test=NAME given");
    end
    test = blm_tests_pkg::make_test(name, tb_if);
    if (test == null) begin
      $fatal(1, "unknown test %s", name);
    end
    test.run();
    $finish;
  end

endmodule
