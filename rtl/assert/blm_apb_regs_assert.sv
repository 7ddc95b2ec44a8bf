// Register file checks

module blm_apb_regs_assert
  import blm_pkg::*;
#(
    parameter  int unsigned IrqBits  = 8,
    parameter  int unsigned LogDepth = 16,
    localparam int unsigned LogFillW = $clog2(LogDepth) + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [        11:0] paddr,
    input logic [        31:0] pwdata,
    input logic [         3:0] pstrb,
    input logic [        31:0] prdata,
    input logic                pready,
    input logic                pslverr,
    input logic                regs_all_flush,
    input logic                regs_host_irq,
    input logic [ IrqBits-1:0] irq_status_q,
    input logic [ IrqBits-1:0] irq_enable_q,
    input logic [ IrqBits-1:0] irq_set,
    input logic [ IrqBits-1:0] irq_clear,
    input logic [LogFillW-1:0] log_fill_q,
    input logic                log_push,
    input logic                log_pop,
    input logic                log_lost,
    input logic                merge_event_valid,
    input logic                trig_setup,
    input logic                trig_write,
    input logic                cap_setup,
    input logic                cap_write,
    input logic                trig_selected_q,
    input logic                cap_selected_q
);

  default clocking cb @(posedge clk);
  endclocking

  // Sampling rst_n in the checks trips the sync-and-async flop warning on the design's reset
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  // Checks that look back one cycle also wait for a cycle out of reset, because an attempt may
  // start in the cycle the reset is released

  // Check at any time that no transfer completes in reset, once reset has been seen
  always_comb begin
    a_not_ready_in_reset :
    assert final (rst_n !== 1'b0 || pready !== 1'b1)
    else $error("blm_apb_regs: pready high while reset is asserted");
  end

  // Check the requester side of the handshake
  a_enable_needs_select :
  assert property (penable |-> psel)
  else $error("blm_apb_regs: penable without psel");

  a_setup_then_access :
  assert property ((psel && !penable) |=> (psel && penable))
  else $error("blm_apb_regs: setup phase not followed by an access phase");

  a_transfer_stable :
  assert property ((psel && !(penable && pready)) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pstrb
  ) && (!pwrite || $stable(
      pwdata
  )))
  else $error("blm_apb_regs: transfer changed before it completed");

  // Check the completer side
  a_zero_wait :
  assert property ($past(rst_n) && psel && penable |-> pready)
  else $error("blm_apb_regs: wait state out of reset");

  a_error_in_access :
  assert property (pslverr |-> psel && penable && pready)
  else $error("blm_apb_regs: pslverr outside an access phase");

  // Capture window rows not written since reset come straight from the SRAM, whose contents are
  // undefined, so only their error bit must be known
  logic window_read;
  assign window_read = (paddr[11:8] == 4'h7) && !pslverr;

  a_read_known :
  assert property (psel && penable && pready && !pwrite |-> !$isunknown(
      pslverr
  ) && (window_read || !$isunknown(
      prdata
  )))
  else $error("blm_apb_regs: read of 0x%03h returns unknown bits", paddr);

  a_error_reads_zero :
  assert property (pslverr && !pwrite |-> prdata == '0)
  else $error("blm_apb_regs: failed read of 0x%03h returns data", paddr);

  // Check the flush pulse
  a_flush_single :
  assert property (regs_all_flush |=> !regs_all_flush)
  else $error("blm_apb_regs: flush longer than one cycle");

  // Check the interrupts
  a_irq_output :
  assert property (regs_host_irq == ((irq_status_q & irq_enable_q) != '0))
  else $error("blm_apb_regs: irq does not match status and enable");

  a_irq_update :
  assert property ($past(
      rst_n
  ) |-> irq_status_q == (($past(
      irq_status_q
  ) & ~$past(
      irq_clear
  )) | $past(
      irq_set
  )))
  else $error("blm_apb_regs: interrupt status changed without a cause or a clear");

  // Check the register bus to the trigger and the capture ring
  a_unit_setup_single :
  assert property (trig_setup || cap_setup |=> !trig_setup && !cap_setup)
  else $error("blm_apb_regs: unit setup longer than one cycle");

  a_unit_write_after_setup :
  assert property ($past(rst_n) && (trig_write || cap_write) |-> $past(trig_setup || cap_setup))
  else $error("blm_apb_regs: unit write without its setup");

  a_unit_one_block :
  assert property (!(trig_setup && cap_setup) && !(trig_selected_q && cap_selected_q))
  else $error("blm_apb_regs: a transfer selects two unit blocks");

  // Check the event log
  a_log_fill_range :
  assert property (log_fill_q <= LogFillW'(LogDepth))
  else $error("blm_apb_regs: event log fill %0d above depth", log_fill_q);

  a_log_pop_busy :
  assert property (log_pop |-> log_fill_q != '0)
  else $error("blm_apb_regs: pop from an empty event log");

  a_log_lost_full :
  assert property (log_lost |-> (log_fill_q == LogFillW'(LogDepth)) && !log_pop)
  else $error("blm_apb_regs: event dropped with room in the log");

  a_log_outcome :
  assert property (merge_event_valid |-> (log_push != log_lost))
  else $error("blm_apb_regs: event neither logged nor counted lost");

  a_log_fill_step :
  assert property ($past(
      rst_n
  ) |-> log_fill_q == $past(
      log_fill_q
  ) + LogFillW'($past(
      log_push
  )) - LogFillW'($past(
      log_pop
  )))
  else $error("blm_apb_regs: event log fill did not follow push and pop");

endmodule

bind blm_apb_regs blm_apb_regs_assert #(
    .IrqBits (IrqBits),
    .LogDepth(LogDepth)
) u_apb_regs_assert (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .regs_all_flush   (regs_all_flush),
    .regs_host_irq    (regs_host_irq),
    .irq_status_q     (irq_status_q),
    .irq_enable_q     (irq_enable_q),
    .irq_set          (irq_set),
    .irq_clear        (irq_clear),
    .log_fill_q       (log_fill_q),
    .log_push         (log_push),
    .log_pop          (log_pop),
    .log_lost         (log_lost),
    .merge_event_valid(merge_regs_event.valid),
    .trig_setup       (regs_trig_req.setup),
    .trig_write       (regs_trig_req.write),
    .cap_setup        (regs_cap_req.setup),
    .cap_write        (regs_cap_req.write),
    .trig_selected_q  (trig_selected_q),
    .cap_selected_q   (cap_selected_q)
);
