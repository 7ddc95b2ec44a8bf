// Reset synchronizer unit test

module blm_sync_tb;

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned HalfPeriodPs = 1176;
  localparam int unsigned PeriodPs = 2 * HalfPeriodPs;
  localparam int unsigned Trials = 300;
  localparam int unsigned Instances = 3;
  localparam int unsigned StageCounts[Instances] = '{2, 3, 4};

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [Instances-1:0] rst_sync_n;

  time last_clk_rise;
  int unsigned edges_since_release[Instances];
  int unsigned releases_seen[Instances];
  bit released;
  bit armed;
  int errors;

  always #(HalfPeriodPs) clk = ~clk;

  always @(posedge clk) last_clk_rise = $time;

  for (genvar index = 0; index < Instances; index++) begin : g_sync
    blm_sync #(
        .STAGES(StageCounts[index])
    ) u_sync (
        .clk       (clk),
        .rst_n     (rst_n),
        .rst_sync_n(rst_sync_n[index])
    );

    // Count rising edges since rst_n was released
    always @(posedge clk) begin
      if (released) edges_since_release[index]++;
    end

    // Release exactly STAGES edges after rst_n, and only on a rising edge; rises before the
    // first reset come from the power-up state and are not checked
    always @(posedge rst_sync_n[index]) begin
      if (armed) begin
        releases_seen[index]++;
        if (!released || !rst_n) begin
          errors++;
          $error("stages %0d: released at %0t while rst_n is low", StageCounts[index], $time);
        end
        if ($time != last_clk_rise) begin
          errors++;
          $error("stages %0d: released at %0t away from a clock edge", StageCounts[index], $time);
        end
        #0;
        if (edges_since_release[index] != StageCounts[index]) begin
          errors++;
          $error("stages %0d: released after %0d edges", StageCounts[index],
                 edges_since_release[index]);
        end
      end
    end
  end

  // Assert rst_n now and check that every output follows before any clock edge
  task automatic assert_reset();
    rst_n = 1'b0;
    released = 1'b0;
    armed = 1'b1;
    #1;
    if (rst_sync_n !== '0) begin
      errors++;
      $error("rst_sync_n %b 1 ps after rst_n fell at %0t", rst_sync_n, $time - 1);
    end
  endtask

  task automatic release_reset();
    rst_n = 1'b1;
    released = 1'b1;
    foreach (edges_since_release[index]) edges_since_release[index] = 0;
  endtask

  // Move to a random point of the clock cycle that is not an edge
  task automatic wait_off_edge(input int unsigned max_ps);
    int unsigned delay_ps;
    do begin
      delay_ps = $urandom_range(max_ps, 1);
    end while (($time + delay_ps) % HalfPeriodPs == 0);
    #(delay_ps);
  endtask

  initial begin
    errors   = 0;
    released = 1'b0;
    $display("blm_sync_tb: stages %p, %0d trials", StageCounts, Trials);

    // Power up in an unknown state, then assert reset between edges
    wait_off_edge(3 * PeriodPs);
    assert_reset();
    repeat (3) @(posedge clk);
    wait_off_edge(HalfPeriodPs - 1);
    release_reset();
    repeat (6) @(posedge clk);
    if (rst_sync_n !== '1) begin
      errors++;
      $error("rst_sync_n %b six edges after the first release", rst_sync_n);
    end

    // Random pulses, short ones included, and assertion during a release
    for (int trial = 0; trial < Trials; trial++) begin
      wait_off_edge(2 * PeriodPs);
      assert_reset();
      wait_off_edge(($urandom_range(3) == 0) ? HalfPeriodPs / 2 : 4 * PeriodPs);
      release_reset();
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(2, 1)) @(posedge clk);
        wait_off_edge(HalfPeriodPs - 1);
        assert_reset();
        wait_off_edge(PeriodPs);
        release_reset();
      end
      repeat (6) @(posedge clk);
      if (rst_sync_n !== '1) begin
        errors++;
        $error("rst_sync_n %b six edges after release in trial %0d", rst_sync_n, trial);
      end
    end

    foreach (releases_seen[index]) begin
      $display("stages %0d: %0d releases", StageCounts[index], releases_seen[index]);
      if (releases_seen[index] < Trials) begin
        errors++;
        $error("stages %0d: only %0d releases", StageCounts[index], releases_seen[index]);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
