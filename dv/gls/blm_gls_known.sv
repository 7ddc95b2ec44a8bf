// Known control outputs

module blm_gls_known
  import blm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pready,
    input logic                 pslverr,
    input logic                 lmon_host_irq,
    input stream_t [NumDir-1:0] lmon_host_stream,
    input event_t               lmon_host_event,
    input replay_t              lmon_host_replay,
    input logic                 lmon_host_trigger
);

  localparam int unsigned Reported = 10;

  bit              reset_seen = 0;
  bit              released = 0;
  longint unsigned checked_cycles = 0;
  longint unsigned unknown_cycles = 0;

  // Gather the control fields, each one qualified by the valid bit that owns it
  function automatic logic [31:0] control_bits();
    logic [31:0] bits = '0;
    bits[0] = pready;
    bits[1] = pslverr;
    bits[2] = lmon_host_irq;
    bits[3] = lmon_host_trigger;
    bits[4] = lmon_host_event.valid;
    bits[5] = lmon_host_replay.valid;
    if (lmon_host_event.valid === 1'b1) begin
      bits[6] = ^lmon_host_event.code;
      bits[7] = lmon_host_event.dir;
    end
    if (lmon_host_replay.valid === 1'b1) begin
      bits[8] = lmon_host_replay.dir;
      bits[9] = ^lmon_host_replay.replay_class;
    end
    for (int unsigned d = 0; d < NumDir; d++) begin
      bits[10+4*d] = lmon_host_stream[d].valid;
      if (lmon_host_stream[d].valid === 1'b1) begin
        bits[11+4*d] = lmon_host_stream[d].kind;
        bits[12+4*d] = ^lmon_host_stream[d].idx;
        bits[13+4*d] = ^lmon_host_stream[d].status;
      end
    end
    return bits;
  endfunction

  // Sample between edges, once the first reset has been released
  always @(negedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1'b1;
    end
    if (reset_seen && rst_n === 1'b1) begin
      released <= 1'b1;
    end
    if (released) begin
      logic [31:0] bits;
      bits = control_bits();
      checked_cycles++;
      if ($isunknown(bits)) begin
        if (unknown_cycles < Reported) begin
          $error("output check: unknown control output at %0t (bits %b)", $time, bits);
        end
        unknown_cycles++;
      end
    end
  end

  final begin
    $display("output check: %0d cycles checked after reset, %0d with an unknown control output",
             checked_cycles, unknown_cycles);
  end

endmodule

bind blm_lmon blm_gls_known u_gls_known (.*);
