// Event log timestamp test

`timescale 1ns / 1ps

module blm_apb_regs_tb;
  import blm_pkg::*;

  localparam int unsigned Sources = 16;
  localparam logic [11:0] AddrEvlogStatus = 12'h020;
  localparam logic [11:0] AddrEvlogEvent = 12'h024;
  localparam logic [11:0] AddrEvlogTsLo = 12'h028;
  localparam logic [11:0] AddrEvlogTsHi = 12'h02C;
  localparam logic [11:0] AddrEvlogPop = 12'h030;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrIrqStatus = 12'h014;
  localparam logic [11:0] AddrEventLost = 12'h608;
  localparam int unsigned Events = 4;

  // Log depth of the specification, and the events presented to a full log
  localparam int unsigned LogDepth = 4;
  localparam int unsigned Overflow = 3;

  logic                 clk;
  logic                 rst_n;
  ts_t                  now;
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic         [11:0]  paddr;
  logic         [31:0]  pwdata;
  logic         [31:0]  prdata;
  logic                 pready;
  logic                 pslverr;
  event_t               merge_regs_event;
  ts_t                  stamps            [Events];
  int                   errors;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = ~clk;
  end

  blm_apb_regs #(
      .Sources(Sources)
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
      .align_regs_stat   ('0),
      .crc_regs_stat     ('0),
      .track_regs_stat   ('0),
      .rebuild_regs_stat ('0),
      .match_regs_stat   ('0),
      .frame_regs_stat   ('0),
      .check_regs_stat   ('0),
      .merge_regs_event  (merge_regs_event),
      .merge_regs_lost   ('0),
      .trig_regs_rsp     ('0),
      .cap_regs_rsp      ('0),
      .trig_regs_fired   (1'b0),
      .cap_regs_stopped  (1'b0),
      .regs_all_cfg_check(),
      .regs_trig_req     (),
      .regs_cap_req      ()
  );

  // Start the time base past bit 32, which a simulation of the whole block never reaches, and
  // move it on every cycle
  localparam ts_t TimeStart = 64'h0000_0005_FFFF_FFF0;
  logic time_run;

  always_ff @(posedge clk) now <= time_run ? now + 1 : TimeStart;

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

  initial begin
    logic [31:0] read;
    logic [31:0] high;
    logic [31:0] low;

    errors = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    merge_regs_event = '0;

    time_run = 1'b0;
    repeat (4) @(posedge clk);
    time_run <= 1'b1;
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Log events whose timestamps differ in the upper word
    $display("regs: logging %0d events with timestamps above 2^32", Events);
    for (int index = 0; index < Events; index++) begin
      stamps[index] = 64'h8000_0000_0000_0000 >> (index * 7) | 64'h1_0000_0000 | ts_t'(index * 3);
      @(posedge clk);
      merge_regs_event <= '{
          valid: 1'b1,
          code: EV_FLIT_CRC_ERROR,
          dir: dir_t'(index[0]),
          seq: seq_t'(index),
          count: 8'd1,
          ts: stamps[index]
      };
      @(posedge clk);
      merge_regs_event <= '0;
    end
    repeat (4) @(posedge clk);

    // Read each entry back and pop it
    for (int index = 0; index < Events; index++) begin
      apb(1'b0, AddrEvlogTsLo, '0, low);
      apb(1'b0, AddrEvlogTsHi, '0, high);
      apb(1'b0, AddrEvlogEvent, '0, read);
      if ({high, low} !== stamps[index] || read[5:0] !== EV_FLIT_CRC_ERROR) begin
        $error("entry %0d reads code %0h ts %016h, expected code %0h ts %016h", index, read[5:0],
               {high, low}, EV_FLIT_CRC_ERROR, stamps[index]);
        errors++;
      end
      apb(1'b1, AddrEvlogPop, 32'h1, read);
    end
    apb(1'b0, AddrEvlogStatus, '0, read);
    if (read != '0) begin
      $error("log status reads %0h after every entry was popped", read);
      errors++;
    end

    // Read the emptied log, whose rows still hold the popped entries
    $display("regs: reading the empty log");
    apb(1'b0, AddrEvlogTsLo, '0, low);
    apb(1'b0, AddrEvlogTsHi, '0, high);
    apb(1'b0, AddrEvlogEvent, '0, read);
    if (low !== '0 || high !== '0 || read !== '0) begin
      $error("empty log reads event %08h ts %08h_%08h, expected 0", read, high, low);
      errors++;
    end

    // Present more events than the log holds; the excess is counted and raises EVENT_LOST
    $display("regs: presenting %0d events to a log of %0d entries", LogDepth + Overflow, LogDepth);
    apb(1'b1, AddrIrqStatus, 32'hFFFF_FFFF, read);
    for (int index = 0; index < LogDepth + Overflow; index++) begin
      @(posedge clk);
      merge_regs_event <= '{
          valid: 1'b1,
          code: EV_GAP_LOST,
          dir: dir_t'(index[0]),
          seq: seq_t'(100 + index),
          count: 8'(index + 1),
          ts: ts_t'(index)
      };
      @(posedge clk);
      merge_regs_event <= '0;
    end
    repeat (4) @(posedge clk);

    apb(1'b0, AddrEvlogStatus, '0, read);
    if (read !== 32'(LogDepth)) begin
      $error("log status reads %0d with a full log, expected %0d", read, LogDepth);
      errors++;
    end
    apb(1'b0, AddrIrqStatus, '0, read);
    if (read[1] !== 1'b1) begin
      $error("IRQ_STATUS reads %08h after events were lost, EVENT_LOST is clear", read);
      errors++;
    end
    apb(1'b1, AddrCtrl, 32'h5, read);
    apb(1'b0, AddrEventLost, '0, read);
    if (read !== 32'(Overflow)) begin
      $error("EVENT_LOST reads %0d, expected %0d", read, Overflow);
      errors++;
    end

    // Read the full log back, oldest first
    for (int index = 0; index < LogDepth; index++) begin
      apb(1'b0, AddrEvlogEvent, '0, read);
      apb(1'b0, AddrEvlogTsLo, '0, low);
      if (read[5:0] !== EV_GAP_LOST || read[17:8] !== 10'(100 + index) || read[31:24] !== 8'(index + 1)
          || low !== 32'(index)) begin
        $error("full log entry %0d reads %08h ts %0d, expected seq %0d count %0d ts %0d", index,
               read, low, 100 + index, index + 1, index);
        errors++;
      end
      apb(1'b1, AddrEvlogPop, 32'h1, read);
    end
    apb(1'b0, AddrEvlogStatus, '0, read);
    if (read != '0) begin
      $error("log status reads %0h after the full log was emptied", read);
      errors++;
    end

    $display("regs: %0d entries checked, %0d errors", Events + LogDepth, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
