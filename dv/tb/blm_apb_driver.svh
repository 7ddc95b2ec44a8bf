// APB4 master

class blm_apb_driver;

  virtual blm_tb_if vif;
  int max_wait = 64;
  int errors;
  int transfers;
  longint last_ts;
  int last_waits;

  function new(virtual blm_tb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Run one transfer. With now set the setup phase starts in the current cycle, and with
  // chained the port stays selected so that the next transfer can follow at once.
  task transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                output logic [31:0] rdata, output bit slverr, input bit now = 0, input bit chained = 0);
    int waits = 0;

    if (!now) @(negedge vif.clk);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = 3'b000;
    @(negedge vif.clk);
    vif.penable = 1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) break;
      if (vif.pready !== 1'b0) begin
        $error("apb: pready is %b at 0x%03h", vif.pready, addr);
        errors++;
      end
      if (++waits > max_wait) begin
        $error("apb: no pready after %0d cycles at 0x%03h", waits, addr);
        errors++;
        break;
      end
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    last_ts = vif.ts;
    last_waits = waits;
    transfers++;
    @(negedge vif.clk);
    if (!chained) idle();
  endtask

  task write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF, bit expect_error = 0,
             bit now = 0, bit chained = 0);
    logic [31:0] unused;
    bit slverr;
    transfer(1, addr, data, strb, unused, slverr, now, chained);
    if (slverr !== expect_error) begin
      $error("apb: write 0x%03h pslverr %b, expected %b", addr, slverr, expect_error);
      errors++;
    end
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0, input bit now = 0);
    bit slverr;
    transfer(0, addr, '0, '0, data, slverr, now);
    if (slverr !== expect_error) begin
      $error("apb: read 0x%03h pslverr %b, expected %b", addr, slverr, expect_error);
      errors++;
    end
    if ($isunknown(data)) begin
      $error("apb: read 0x%03h returned %h", addr, data);
      errors++;
    end
  endtask

endclass
