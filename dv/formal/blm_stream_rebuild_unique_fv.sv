// Stream uniqueness proof

module blm_stream_rebuild_unique_fv
  import blm_pkg::*;
  import blm_fv_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input choice_t choose
);

  localparam int unsigned HalfSpace = SeqSpace / 2;

  logic                   flush;
  stream_t                stream;

  logic    [SeqSpace-1:0] passed_q;
  logic    [SeqSpace-1:0] passed_d;
  logic                   delivers;
  logic                   fresh;
  logic    [      SeqW:0] item_length;

  blm_stream_rebuild_bench u_bench (
      .clk                (clk),
      .rst_n              (rst_n),
      .choose             (choose),
      .watch              ('0),
      .flush              (flush),
      .rebuild_host_stream(stream)
  );

  // A delivered flit was neither delivered nor declared a gap in the last half sequence space
  assign delivers = stream.valid && stream.kind == STREAM_FLIT && stream.idx == 2'd0;
  assign fresh = !delivers || !passed_q[stream.seq];

  // Mark the positions an item covers and forget the half space ahead of it
  assign item_length = (stream.kind == STREAM_FLIT) ? (SeqW + 1)'(1) : stream.count;

  always_comb begin
    passed_d = passed_q;
    if (item_start(stream)) begin
      if (stream.kind == STREAM_GAP && stream.count == '0) begin
        passed_d = '0;
      end else begin
        for (int unsigned position = 0; position < SeqSpace; position++) begin
          if ((SeqW + 1)'(seq_diff(seq_t'(position), stream.seq)) < item_length) begin
            passed_d[position] = 1'b1;
          end else if ((SeqW + 1)'(seq_diff(
                  seq_t'(position), stream.seq
              )) < item_length + (SeqW + 1)'(HalfSpace)) begin
            passed_d[position] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (flush) begin
      passed_q <= '0;
    end else begin
      passed_q <= passed_d;
    end
  end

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
      a_fresh : assert (fresh);
    end
  end

  // Reach a late replay that is dropped after its gap
  always_comb begin
    if (rst_n) begin
      c_late : cover (u_bench.u_dut.late_en);
      c_duplicate : cover (u_bench.u_dut.stat_d.duplicate);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_fresh :
  assert property (delivers |-> !passed_q[stream.seq]);
`endif

endmodule
