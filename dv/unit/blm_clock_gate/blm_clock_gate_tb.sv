// Clock gate unit test

module blm_clock_gate_tb;

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned HalfPeriodPs = 1176;
  localparam int unsigned RandomCycles = 4000;

  logic clk = 1'b0;
  logic en = 1'b0;
  logic test_en = 1'b0;
  logic gclk;

  time last_clk_edge;
  time gclk_rise;
  logic expected_pulse = 1'b0;
  bit checking = 1'b0;
  int unsigned cycles;
  int unsigned pulses_expected;
  int unsigned pulses_seen;
  int unsigned test_en_pulses;
  int errors;

  blm_clock_gate u_gate (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  // Generate the clock and note what the gate must pass on each rising edge
  always begin
    #(HalfPeriodPs);
    last_clk_edge = $time;
    if (!clk) begin
      expected_pulse = en | test_en;
      cycles++;
      if (expected_pulse) pulses_expected++;
      if (test_en && !en) test_en_pulses++;
    end
    clk = ~clk;
  end

  // Every gclk edge must fall on a clock edge of the same direction
  always @(gclk) begin
    if (checking && gclk !== 1'bx) begin
      if ($time != last_clk_edge || gclk !== clk) begin
        errors++;
        $error("gclk changed to %b at %0t away from a clock edge", gclk, $time);
      end
      if (gclk) begin
        gclk_rise = $time;
        pulses_seen++;
      end else if ($time - gclk_rise != HalfPeriodPs) begin
        errors++;
        $error("gclk pulse of %0t at %0t", $time - gclk_rise, $time);
      end
    end
  end

  // Check the gated level just after each rising edge and in mid-phase
  always @(posedge clk) begin
    if (checking) begin
      #1;
      if (gclk !== expected_pulse) begin
        errors++;
        $error("gclk %b after the rising edge at %0t, expected %b", gclk, $time, expected_pulse);
      end
    end
  end

  // Wait a random time that never lands on a clock edge
  task automatic wait_off_edge(input int unsigned max_ps);
    int unsigned delay_ps;
    longint unsigned target_ps;
    do begin
      delay_ps  = $urandom_range(max_ps, 1);
      target_ps = $time + delay_ps;
    end while (target_ps % HalfPeriodPs == 0);
    #(delay_ps);
  endtask

  // Move to a given point of the current or next clock phase
  task automatic wait_phase(input logic level, input int unsigned offset_ps);
    if (level) @(posedge clk);
    else @(negedge clk);
    #(offset_ps);
  endtask

  initial begin
    errors = 0;
    $display("blm_clock_gate_tb: half period %0d ps", HalfPeriodPs);
    repeat (2) @(posedge clk);
    checking = 1'b1;

    // Enable rising and falling while the clock is high must not touch this pulse
    $display("directed: enable changes in the high phase");
    for (int trial = 0; trial < 20; trial++) begin
      wait_phase(1'b1, $urandom_range(HalfPeriodPs - 1, 1));
      en = ~en;
      wait_phase(1'b1, $urandom_range(HalfPeriodPs - 1, 1));
      en = ~en;
      #1;
      en = ~en;
    end

    // A short enable pulse inside the low phase must not produce a pulse
    $display("directed: enable pulses in the low phase");
    en = 1'b0;
    for (int trial = 0; trial < 20; trial++) begin
      wait_phase(1'b0, $urandom_range(HalfPeriodPs / 2, 1));
      en = 1'b1;
      #($urandom_range(HalfPeriodPs / 3, 1));
      en = 1'b0;
    end

    // Test enable alone opens the gate
    $display("directed: test enable");
    wait_phase(1'b0, 100);
    test_en = 1'b1;
    repeat (4) @(posedge clk);
    wait_phase(1'b0, 100);
    test_en = 1'b0;

    // Random asynchronous enables
    $display("random: %0d cycles", RandomCycles);
    fork
      repeat (RandomCycles) @(posedge clk);
      forever begin
        wait_off_edge(3 * HalfPeriodPs);
        if ($urandom_range(7) == 0) test_en = ~test_en;
        else en = ~en;
      end
    join_any
    disable fork;
    en = 1'b0;
    test_en = 1'b0;
    repeat (2) @(posedge clk);
    checking = 1'b0;

    $display("%0d cycles, %0d pulses expected, %0d seen, %0d by test enable alone", cycles,
             pulses_expected, pulses_seen, test_en_pulses);
    if (pulses_seen == 0 || pulses_seen == cycles || test_en_pulses == 0) begin
      errors++;
      $error("stimulus did not both pass and block edges");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
