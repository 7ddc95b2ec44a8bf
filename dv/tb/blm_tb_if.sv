// Testbench pin interface

interface blm_tb_if (
    input logic clk
);
  import blm_pkg::*;

  // Reset and timestamp copy
  logic rst_n;
  logic [1:0] rst_sync;
  ts_t ts;
  logic released;

  // PCS input
  logic [NumDir-1:0] pcs_lmon_valid;
  logic [NumDir-1:0] pcs_lmon_os;
  logic [NumDir-1:0] pcs_lmon_sod;
  logic [NumDir-1:0][PcsW-1:0] pcs_lmon_data;
  logic [NumDir-1:0][1:0] pcs_lmon_width;
  logic [NumDir-1:0] pcs_lmon_reverse;
  logic [NumDir-1:0][1:0] pcs_lmon_rate;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // Host outputs
  logic lmon_host_irq;
  stream_t [NumDir-1:0] lmon_host_stream;
  event_t lmon_host_event;
  replay_t lmon_host_replay;
  logic lmon_host_trigger;

  // Watchdog limit in cycles
  longint unsigned watchdog_cycles;

  // Mirror the two-stage reset synchronizer and the timestamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_sync <= '0;
    end else begin
      rst_sync <= {rst_sync[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_sync[1]) begin
      ts <= '0;
    end else begin
      ts <= ts + 1'b1;
    end
  end

  assign released = rst_sync[1];

endinterface
