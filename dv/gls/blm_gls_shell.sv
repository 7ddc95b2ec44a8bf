// Gate-level shell of the link monitor

module blm_lmon
  import blm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic    [NumDir-1:0]           pcs_lmon_valid,
    input  logic    [NumDir-1:0]           pcs_lmon_os,
    input  logic    [NumDir-1:0]           pcs_lmon_sod,
    input  logic    [NumDir-1:0][PcsW-1:0] pcs_lmon_data,
    input  logic    [NumDir-1:0][     1:0] pcs_lmon_width,
    input  logic    [NumDir-1:0]           pcs_lmon_reverse,
    input  logic    [NumDir-1:0][     1:0] pcs_lmon_rate,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic    [      11:0]           paddr,
    input  logic    [      31:0]           pwdata,
    input  logic    [       3:0]           pstrb,
    input  logic    [       2:0]           pprot,
    output logic    [      31:0]           prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic                           lmon_host_irq,
    output stream_t [NumDir-1:0]           lmon_host_stream,
    output event_t                         lmon_host_event,
    output replay_t                        lmon_host_replay,
    output logic                           lmon_host_trigger
);

  // The testbench's transaction model reads these nets of the RTL, which the netlist does not
  // keep. They stay unknown here, which the model takes as no header and no departure, so a
  // gate-level run must not compare transactions (+check_txn).
  frame_beat_t [NumDir-1:0] frame_check_beat;
  logic        [NumDir-1:0] frame_check_evict;
  logic        [NumDir-1:0] check_frame_take;
  txn_slots_t  [NumDir-1:0] check_trig_txn;

  assign frame_check_beat  = 'x;
  assign frame_check_evict = 'x;
  assign check_frame_take  = 'x;
  assign check_trig_txn    = 'x;

  // Netlist, its top renamed by the gate-level script
  blm_lmon_gates u_gates (
      .clk              (clk),
      .rst_n            (rst_n),
      .pcs_lmon_valid   (pcs_lmon_valid),
      .pcs_lmon_os      (pcs_lmon_os),
      .pcs_lmon_sod     (pcs_lmon_sod),
      .pcs_lmon_data    (pcs_lmon_data),
      .pcs_lmon_width   (pcs_lmon_width),
      .pcs_lmon_reverse (pcs_lmon_reverse),
      .pcs_lmon_rate    (pcs_lmon_rate),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .lmon_host_irq    (lmon_host_irq),
      .lmon_host_stream (lmon_host_stream),
      .lmon_host_event  (lmon_host_event),
      .lmon_host_replay (lmon_host_replay),
      .lmon_host_trigger(lmon_host_trigger)
  );

endmodule
