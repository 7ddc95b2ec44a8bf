// Statistics counter width test

`timescale 1ns / 1ps

module blm_apb_regs_stat_tb;
  import blm_pkg::*;

  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrCrcCleanLo = 12'h420;
  localparam logic [11:0] AddrCrcCleanHi = 12'h424;
  localparam logic [11:0] AddrCrcUncorrectable = 12'h42C;
  localparam logic [11:0] AddrOsBeat = 12'h408;
  localparam logic [11:0] AddrFrameHeaders = 12'h4A4;
  localparam logic [11:0] AddrCheckTagReuse = 12'h4B4;
  localparam logic [11:0] DirStride = 12'h100;

  // CTRL values: enable with snapshot, clear, or both
  localparam logic [31:0] CtrlSnapshot = 32'h5;
  localparam logic [31:0] CtrlClear = 32'h9;
  localparam logic [31:0] CtrlSnapshotClear = 32'hD;

  // Widths of the specification's counter table
  localparam int unsigned FaultW = 16;
  localparam int unsigned TrafficW = 32;
  localparam logic [31:0] FaultMax = 32'((64'd1 << FaultW) - 1);
  localparam int unsigned TagStep = 8;

  localparam int unsigned ShortRun = 1000;
  localparam int unsigned ReportEvery = 1 << 14;

  logic                     clk;
  logic                     rst_n;
  ts_t                      now;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic        [      11:0] paddr;
  logic        [      31:0] pwdata;
  logic        [      31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  align_stat_t [NumDir-1:0] align_stat;
  crc_stat_t   [NumDir-1:0] crc_stat;
  frame_stat_t [NumDir-1:0] frame_stat;
  check_stat_t [NumDir-1:0] check_stat;
  int                       errors;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = ~clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1;
  end

  blm_apb_regs #(
      .Sources(16)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .now               (now),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (4'hF),
      .pprot             (3'd0),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .regs_all_cfg      (),
      .regs_all_flush    (),
      .regs_host_irq     (),
      .align_regs_status ('0),
      .align_regs_stat   (align_stat),
      .crc_regs_stat     (crc_stat),
      .track_regs_stat   ('0),
      .rebuild_regs_stat ('0),
      .match_regs_stat   ('0),
      .frame_regs_stat   (frame_stat),
      .check_regs_stat   (check_stat),
      .merge_regs_event  ('0),
      .merge_regs_lost   ('0),
      .trig_regs_rsp     ('0),
      .cap_regs_rsp      ('0),
      .trig_regs_fired   (1'b0),
      .cap_regs_stopped  (1'b0),
      .regs_all_cfg_check(),
      .regs_trig_req     (),
      .regs_cap_req      ()
  );

  task automatic apb(input logic write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    read = prdata;
    if (pslverr) begin
      $error("access to 0x%03h completes with pslverr", address);
      errors++;
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] value,
                             input string what);
    logic [31:0] read;
    apb(1'b0, address, '0, read);
    if (read !== value) begin
      $error("%s: 0x%03h reads %08h, expected %08h", what, address, read, value);
      errors++;
    end
  endtask

  task automatic control(input logic [31:0] value);
    logic [31:0] read;
    apb(1'b1, AddrCtrl, value, read);
  endtask

  // Hold the uncorrectable pulse of direction 0 and the ordered-set beat pulse of direction 1
  // high for a number of cycles, add 16 headers a cycle to the framer counter of direction 0
  // and 8 tag reuses a cycle to the checker counter of direction 1
  task automatic pulse(input longint unsigned cycles);
    for (longint unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      crc_stat[0].uncorrectable <= 1'b1;
      align_stat[1].os_beat <= 1'b1;
      frame_stat[0].headers <= 5'd16;
      check_stat[1].tag_reuse <= 4'(TagStep);
      if (cycle % ReportEvery == ReportEvery - 1) begin
        $display("stat: %0d of %0d cycles of increments", cycle + 1, cycles);
      end
    end
    @(posedge clk);
    crc_stat   <= '0;
    align_stat <= '0;
    frame_stat <= '0;
    check_stat <= '0;
    repeat (8) @(posedge clk);
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    align_stat = '0;
    crc_stat = '0;
    frame_stat = '0;
    check_stat = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Count a short run exactly, in counters of three widths and two steps
    $display("stat: %0d cycles of increments", ShortRun);
    pulse(ShortRun);
    control(CtrlSnapshot);
    expect_read(AddrCrcUncorrectable, 32'(ShortRun), "16-bit counter after a short run");
    expect_read(AddrOsBeat + DirStride, 32'(ShortRun), "32-bit counter after a short run");
    expect_read(AddrFrameHeaders, 32'(16 * ShortRun), "32-bit counter of 16 a cycle");
    expect_read(AddrCheckTagReuse + DirStride, 32'(TagStep * ShortRun),
                "16-bit counter of 8 a cycle");
    expect_read(AddrCrcUncorrectable + DirStride, '0, "counter of the other direction");
    expect_read(AddrCrcCleanLo, '0, "48-bit counter with no increments");

    // Read and clear in one write, then see the cleared set
    control(CtrlSnapshotClear);
    expect_read(AddrCrcUncorrectable, 32'(ShortRun), "shadow of a snapshot with clear");
    control(CtrlSnapshot);
    expect_read(AddrCrcUncorrectable, '0, "snapshot after the clear");
    expect_read(AddrOsBeat + DirStride, '0, "32-bit snapshot after the clear");

    // Run the 16-bit counters past their range
    $display("stat: %0d cycles of increments, past the %0d-bit range", FaultMax + 64, FaultW);
    pulse(longint'(FaultMax) + 64);
    control(CtrlSnapshot);
    expect_read(AddrCrcUncorrectable, FaultMax, "16-bit counter past its range");
    expect_read(AddrCheckTagReuse + DirStride, FaultMax,
                "16-bit counter of 8 a cycle past its range");
    expect_read(AddrOsBeat + DirStride, FaultMax + 64, "32-bit counter above 16 bits");
    expect_read(AddrFrameHeaders, 32'(16 * (longint'(FaultMax) + 64)),
                "32-bit counter of 16 a cycle above 16 bits");
    expect_read(AddrCrcCleanHi, '0, "HI word of a 48-bit counter with no increments");

    // Keep the saturated counters at all ones, then read and clear them
    pulse(ShortRun);
    control(CtrlSnapshotClear);
    expect_read(AddrCrcUncorrectable, FaultMax, "saturated counter after more increments");
    expect_read(AddrCheckTagReuse + DirStride, FaultMax,
                "saturated counter of 8 a cycle after more increments");
    expect_read(AddrOsBeat + DirStride, FaultMax + 64 + ShortRun, "32-bit counter still counting");
    control(CtrlSnapshot);
    expect_read(AddrCrcUncorrectable, '0, "saturated counter after a clear");
    expect_read(AddrCheckTagReuse + DirStride, '0, "saturated counter of 8 a cycle after a clear");

    // Count again from zero after the clear
    pulse(ShortRun);
    control(CtrlClear);
    pulse(3);
    control(CtrlSnapshot);
    expect_read(AddrCrcUncorrectable, 32'd3, "counter restarted after a clear alone");
    expect_read(AddrFrameHeaders, 32'd48, "32-bit counter restarted after a clear alone");
    expect_read(AddrCheckTagReuse + DirStride, 32'(3 * TagStep),
                "16-bit counter of 8 a cycle restarted after a clear alone");

    $display("stat: counter widths %0d and %0d checked, %0d errors", FaultW, TrafficW, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
