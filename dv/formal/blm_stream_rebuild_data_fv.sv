// Delivered data proof

module blm_stream_rebuild_data_fv
  import blm_pkg::*;
  import blm_fv_pkg::*;
#(
    parameter int unsigned ByteIndex = 5
) (
    input logic    clk,
    input logic    rst_n,
    input choice_t choose,
    input watch_t  watch_choice
);

  localparam int unsigned MetaByte = CrcFirst - 3 * BeatBytes;

  logic    flush;
  stream_t stream;
  watch_t  watch_q;
  logic    watched_beat;
  logic    data_match;

  if (ByteIndex >= MetaByte) begin : g_bad_byte
    $error("blm_stream_rebuild_data_fv: byte %0d of beat 3 carries metadata", ByteIndex);
  end

  // Pick the watched flit during reset. The byte column is fixed, so the proof keeps only that
  // column of each bank, and every column takes the same path through the banks.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= watch_choice;
      watch_q.valid <= 1'b1;
      watch_q.byte_index <= 6'(ByteIndex);
    end
  end

  blm_stream_rebuild_bench u_bench (
      .clk                (clk),
      .rst_n              (rst_n),
      .choose             (choose),
      .watch              (watch_q),
      .flush              (flush),
      .rebuild_host_stream(stream)
  );

  // Compare the watched byte of every delivered copy of the watched sequence
  assign watched_beat = stream.valid && stream.kind == STREAM_FLIT && stream.seq == watch_q.seq &&
      stream.idx == watch_q.idx;
  assign data_match = stream.data[8*watch_q.byte_index+:8] == watch_q.value;

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == started_q);
  end

  always_comb begin
    if (rst_n) begin
      a_data_match : assert (!watched_beat || data_match);
    end
  end

  // Reach a delivery of the watched byte
  always_comb begin
    if (rst_n) begin
      c_watched : cover (watched_beat);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_data_match :
  assert property (watched_beat |-> data_match);
`endif

endmodule
