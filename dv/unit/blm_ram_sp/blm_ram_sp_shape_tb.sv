// RAM wrapper check for one shape

module blm_ram_sp_shape_tb #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned RandomCycles = 2000,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  timeunit 1ns; timeprecision 1ps;

  logic                        ce;
  logic                        we;
  logic        [AddrWidth-1:0] addr;
  logic        [    WIDTH-1:0] wdata;
  logic        [    WIDTH-1:0] rdata;

  logic        [    WIDTH-1:0] model_mem      [DEPTH];
  logic        [    WIDTH-1:0] expected_rdata;
  logic                        expected_valid;
  int unsigned                 reads;
  int unsigned                 writes;

  blm_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word[chunk+:32] = $urandom();
    end
    return word;
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr();
    return AddrWidth'($urandom_range(DEPTH - 1));
  endfunction

  // Drive one cycle, update the model at the edge and check the output after it
  task automatic step(input logic ce_in, input logic we_in, input logic [AddrWidth-1:0] addr_in,
                      input logic [WIDTH-1:0] wdata_in);
    ce    = ce_in;
    we    = we_in;
    addr  = addr_in;
    wdata = wdata_in;
    @(posedge clk);
    if (ce_in && !we_in) begin
      expected_rdata = model_mem[addr_in];
      expected_valid = 1'b1;
      reads++;
    end
    if (ce_in && we_in) begin
      model_mem[addr_in] = wdata_in;
      writes++;
    end
    #1;
    if (expected_valid && rdata !== expected_rdata) begin
      errors++;
      $error("%0dx%0d: rdata %h, expected %h after %s of address %0d", DEPTH, WIDTH, rdata,
             expected_rdata, !ce_in ? "idle" : we_in ? "write" : "read", addr_in);
    end
  endtask

  initial begin
    logic [AddrWidth-1:0] address;
    logic [    WIDTH-1:0] word;

    done = 1'b0;
    errors = 0;
    reads = 0;
    writes = 0;
    expected_valid = 1'b0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wait (start);
    @(posedge clk);
    #1;

    // Fill every word, then read every word back
    for (int index = 0; index < DEPTH; index++) begin
      step(1'b1, 1'b1, AddrWidth'(index), random_word());
    end
    for (int index = DEPTH - 1; index >= 0; index--) begin
      step(1'b1, 1'b0, AddrWidth'(index), '0);
    end

    // Read right after write, to the same and to another word
    for (int trial = 0; trial < 64; trial++) begin
      address = random_addr();
      step(1'b1, 1'b1, address, random_word());
      step(1'b1, 1'b0, address, '0);
      step(1'b1, 1'b1, random_addr(), random_word());
      step(1'b1, 1'b0, random_addr(), '0);
    end

    // A write or an idle cycle must leave rdata unchanged, also on the read word
    for (int trial = 0; trial < 64; trial++) begin
      address = random_addr();
      step(1'b1, 1'b0, address, '0);
      step(1'b1, 1'b1, address, random_word());
      step(1'b0, 1'b0, random_addr(), random_word());
      step(1'b0, 1'b1, random_addr(), random_word());
      step(1'b1, 1'b1, random_addr(), random_word());
      step(1'b1, 1'b0, address, '0);
    end

    // Random traffic against the model
    for (int cycle = 0; cycle < RandomCycles; cycle++) begin
      step($urandom_range(3) != 0, $urandom_range(1) != 0, random_addr(), random_word());
    end

    ce = 1'b0;
    $display("%0dx%0d: %0d writes, %0d reads, %0d errors", DEPTH, WIDTH, writes, reads, errors);
    done = 1'b1;
  end

endmodule
