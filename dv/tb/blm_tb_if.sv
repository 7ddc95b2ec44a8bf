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

  // Hash of every PCS input the DUT samples, per direction
  longint unsigned stimulus_hash[NumDir];
  longint unsigned stimulus_cycles;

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

  // Fold one 64-bit word into an FNV-1a hash
  function automatic longint unsigned fold(longint unsigned hash, longint unsigned word);
    return (hash ^ word) * 64'h0000_0100_0000_01B3;
  endfunction

  // Hash the PCS inputs at every rising edge, idle cycles included, so that two runs with the
  // same hash drove the same beats in the same cycles
  initial begin
    longint unsigned hash;
    foreach (stimulus_hash[d]) stimulus_hash[d] = 64'hCBF2_9CE4_8422_2325;
    stimulus_cycles = 0;
    forever begin
      @(posedge clk);
      stimulus_cycles++;
      for (int d = 0; d < NumDir; d++) begin
        hash = fold(stimulus_hash[d], 64'({pcs_lmon_valid[d], pcs_lmon_os[d], pcs_lmon_sod[d], pcs_lmon_width[d],
                                           pcs_lmon_reverse[d], pcs_lmon_rate[d]}));
        for (int w = 0; w < PcsW / 64; w++) hash = fold(hash, pcs_lmon_data[d][64*w+:64]);
        stimulus_hash[d] = hash;
      end
    end
  end

endinterface
