// Timestamp counter test

module blm_timestamp_tb;

  localparam int unsigned Width = 8;
  localparam int unsigned Cycles = 1100;

  logic                    clk;
  logic                    rst_n;
  logic        [Width-1:0] count;
  logic        [Width-1:0] expected;
  int unsigned             errors;

  blm_timestamp #(
      .Width(Width)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .count(count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Compare against a plain counter across several wraps of both halves
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    expected = '0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (count !== expected) begin
        $error("timestamp: cycle %0d reads %0h, expected %0h", cycle, count, expected);
        errors++;
      end
      @(posedge clk);
      #0.5 expected = expected + Width'(1);
    end

    // Reset in mid-count and compare again from zero
    rst_n = 1'b0;
    #0.5
    if (count !== '0) begin
      $error("timestamp: reset leaves %0h", count);
      errors++;
    end
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    expected = '0;
    repeat (300) begin
      if (count !== expected) begin
        $error("timestamp: after reset reads %0h, expected %0h", count, expected);
        errors++;
      end
      @(posedge clk);
      #0.5 expected = expected + Width'(1);
    end

    $display("timestamp: %0d cycles compared over %0d wraps, %0d errors", Cycles + 300,
             (Cycles + 300) >> Width, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
