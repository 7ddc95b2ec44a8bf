// Statistics counter ring test

module blm_regs_ring_tb;

  localparam int unsigned Cycles = 120_000;
  localparam int unsigned ReportEvery = 20_000;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Drive one narrow ring against a saturating model, so saturation is reached within the run
  blm_regs_ring_check #(
      .Counters(5),
      .Width   (12),
      .StepW   (3),
      .Name    ("multi")
  ) u_multi_check (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .errors()
  );

  blm_regs_ring_check #(
      .Counters(54),
      .Width   (10),
      .StepW   (1),
      .Name    ("single")
  ) u_single_check (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .errors()
  );

  blm_regs_ring_check #(
      .Counters(17),
      .Width   (16),
      .StepW   (6),
      .Name    ("wide step")
  ) u_wide_step_check (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .errors()
  );

  // Use a ring of a power of two, whose index has no spare value past the last counter
  blm_regs_ring_check #(
      .Counters(8),
      .Width   (11),
      .StepW   (3),
      .Name    ("power of two")
  ) u_power_check (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .errors()
  );

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (cycle = 1; cycle <= Cycles; cycle++) begin
      @(posedge clk);
      if (cycle % ReportEvery == 0) begin
        $display("regs_ring: cycle %0d, errors %0d %0d %0d %0d", cycle, u_multi_check.errors,
                 u_single_check.errors, u_wide_step_check.errors, u_power_check.errors);
      end
    end
    errors = u_multi_check.errors + u_single_check.errors + u_wide_step_check.errors
        + u_power_check.errors;
    u_multi_check.summary();
    u_single_check.summary();
    u_wide_step_check.summary();
    u_power_check.summary();
    if (errors == 0 && u_multi_check.complete() && u_single_check.complete()
        && u_wide_step_check.complete() && u_power_check.complete()) begin
      $display("TEST PASSED");
    end else begin
      $error("regs_ring: %0d errors", errors);
    end
    $finish;
  end

endmodule

// One ring, its stimulus and its model
module blm_regs_ring_check #(
    parameter int unsigned Counters = 5,
    parameter int unsigned Width = 10,
    parameter int unsigned StepW = 3,
    parameter string Name = "ring",
    localparam int unsigned IndexW = $clog2(Counters)
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned cycle,
    output int unsigned errors
);

  localparam longint unsigned Max = (64'd1 << Width) - 1;

  logic            [Counters-1:0][StepW-1:0] step;
  logic                                      clear;
  logic                                      snapshot;
  logic                                      sample;
  logic            [  IndexW-1:0]            index;
  logic            [   Width-1:0]            value;

  longint unsigned                           live            [Counters];
  longint unsigned                           shadow          [Counters];
  longint unsigned                           expected_read;
  bit                                        read_pending;
  int unsigned                               reads;
  int unsigned                               saturated_reads;
  int unsigned                               clears;
  int unsigned                               snapshots;
  int unsigned                               busy_percent;

  blm_regs_ring #(
      .Counters(Counters),
      .Width   (Width),
      .StepW   (StepW)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .stat_ring_step    (step),
      .stat_ring_clear   (clear),
      .stat_ring_snapshot(snapshot),
      .stat_ring_sample  (sample),
      .stat_ring_index   (index),
      .ring_stat_value   (value)
  );

  function automatic void summary();
    $display(
        "regs_ring %s: %0d reads, %0d of them saturated, %0d snapshots, %0d clears, %0d errors",
        Name, reads, saturated_reads, snapshots, clears, errors);
  endfunction

  // The run must have read counters below and at saturation, and seen clears and snapshots
  function automatic bit complete();
    return reads - saturated_reads > 1000 && saturated_reads > 1000 && clears > 5
        && snapshots > 100;
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    saturated_reads = 0;
    clears = 0;
    snapshots = 0;
    read_pending = 0;
    step = '0;
    clear = 0;
    snapshot = 0;
    sample = 0;
    index = '0;
    foreach (live[k]) live[k] = 0;
    foreach (shadow[k]) shadow[k] = 0;
    @(posedge rst_n);

    forever begin
      // Check the read sampled in the last cycle
      if (read_pending) begin
        reads++;
        if (expected_read == Max) saturated_reads++;
        if (value !== Width'(expected_read)) begin
          errors++;
          if (errors <= 10) begin
            $error("regs_ring %s: cycle %0d read gives %0d, expected %0d", Name, cycle, value,
                   expected_read);
          end
        end
      end

      // Vary the load over the run: bursts at full rate, then quiet stretches
      busy_percent = ((cycle / 3000) % 3 == 0) ? 100 : 20;
      for (int unsigned k = 0; k < Counters; k++) begin
        step[k] = ($urandom_range(99) < busy_percent) ? StepW'($urandom()) : '0;
      end
      clear = $urandom_range(3_999) == 0;
      snapshot = $urandom_range(99) < 2;
      // The bus never samples a read at the edge of a snapshot write
      sample = !snapshot && $urandom_range(99) < 60;
      index = IndexW'($urandom_range(Counters - 1));

      read_pending = sample;
      expected_read = shadow[index];

      @(posedge clk);
      #0.1;
      if (snapshot) begin
        snapshots++;
        foreach (live[k]) shadow[k] = live[k];
      end
      if (clear) begin
        clears++;
        foreach (live[k]) live[k] = 0;
      end else begin
        foreach (live[k]) begin
          live[k] = live[k] + step[k];
          if (live[k] > Max) live[k] = Max;
        end
      end
    end
  end

endmodule
