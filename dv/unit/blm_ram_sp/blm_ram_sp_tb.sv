// RAM wrapper unit test

module blm_ram_sp_tb;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Shapes = 7;
  localparam int unsigned TimeoutCycles = 100_000;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic [Shapes-1:0] done;
  int errors[Shapes];
  int total_errors;

  always #1.176 clk = ~clk;

  // Flops: small array and the reduced replay table
  blm_ram_sp_shape_tb #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_flops_64x32 (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .errors(errors[0])
  );

  blm_ram_sp_shape_tb #(
      .DEPTH(64),
      .WIDTH(34)
  ) u_flops_64x34 (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Macros: replay table, hold buffer bank and its reduced form
  blm_ram_sp_shape_tb #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_macro_256x34 (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .errors(errors[2])
  );

  blm_ram_sp_shape_tb #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_macro_64x256 (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .errors(errors[3])
  );

  blm_ram_sp_shape_tb #(
      .DEPTH(32),
      .WIDTH(256)
  ) u_macro_32x256 (
      .clk   (clk),
      .start (start),
      .done  (done[4]),
      .errors(errors[4])
  );

  // Tiled macros: reduced and full capture ring
  blm_ram_sp_shape_tb #(
      .DEPTH(64),
      .WIDTH(512)
  ) u_tiled_64x512 (
      .clk   (clk),
      .start (start),
      .done  (done[5]),
      .errors(errors[5])
  );

  blm_ram_sp_shape_tb #(
      .DEPTH(512),
      .WIDTH(512)
  ) u_tiled_512x512 (
      .clk   (clk),
      .start (start),
      .done  (done[6]),
      .errors(errors[6])
  );

  // Check the tiling of the capture ring through its macro models
  task automatic check_capture_tiling();
    logic [511:0] word;
    logic [255:0] upper_right;

    word = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    u_tiled_512x512.ce = 1'b1;
    u_tiled_512x512.we = 1'b1;
    u_tiled_512x512.addr = 9'h1A5;
    u_tiled_512x512.wdata = word;
    @(posedge clk);
    #1;
    u_tiled_512x512.ce = 1'b0;
    upper_right =
        u_tiled_512x512.u_ram.g_macros.g_row[1].g_column[1].g_256x256.u_macro.mem_q[8'hA5];
    if (upper_right !== word[511:256]) begin
      total_errors++;
      $error("512x512: upper half of row 0x1A5 not found in macro row 1, column 1");
    end else begin
      $display("512x512: row 0x1A5 lands in macro row 1, column 1 as expected");
    end
  endtask

  initial begin
    total_errors = 0;
    $display("blm_ram_sp_tb: %0d shapes", Shapes);
    repeat (2) @(posedge clk);
    start = 1'b1;
    fork
      wait (&done);
      begin
        repeat (TimeoutCycles) @(posedge clk);
        $error("timeout with done = %b", done);
        total_errors++;
      end
    join_any
    disable fork;
    check_capture_tiling();
    foreach (errors[shape]) total_errors += errors[shape];
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
