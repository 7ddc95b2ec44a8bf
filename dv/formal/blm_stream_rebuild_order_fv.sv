// Stream order proof

module blm_stream_rebuild_order_fv
  import blm_pkg::*;
  import blm_fv_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input choice_t choose
);

  logic      flush;
  stream_t   stream;

  logic      next_known_q;
  seq_t      next_q;
  logic      in_flit_q;
  seq_t      flit_seq_q;
  beat_idx_t flit_idx_q;
  logic      starts;
  logic      start_in_order;
  logic      beat_in_order;

  blm_stream_rebuild_bench u_bench (
      .clk                (clk),
      .rst_n              (rst_n),
      .choose             (choose),
      .watch              ('0),
      .flush              (flush),
      .rebuild_host_stream(stream)
  );

  assign starts = item_start(stream);

  // Every item starts where the previous one ended
  assign start_in_order = !starts || !next_known_q || (stream.seq == next_q);

  // Beats 1 to 3 follow their beat 0, and no marker cuts into a flit
  always_comb begin
    beat_in_order = 1'b1;
    if (stream.valid) begin
      if (stream.kind == STREAM_FLIT && stream.idx != 2'd0) begin
        beat_in_order = in_flit_q && (stream.seq == flit_seq_q) &&
            (stream.idx == flit_idx_q + 2'd1);
      end else begin
        beat_in_order = !in_flit_q;
      end
    end
  end

  // Follow the end of the last item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_known_q <= 1'b0;
      next_q <= '0;
      in_flit_q <= 1'b0;
      flit_seq_q <= '0;
      flit_idx_q <= '0;
    end else if (flush) begin
      next_known_q <= 1'b0;
      in_flit_q <= 1'b0;
    end else if (stream.valid) begin
      if (stream.kind == STREAM_FLIT) begin
        next_known_q <= 1'b1;
        next_q <= stream.seq + 1'b1;
        in_flit_q <= stream.idx != 2'd3;
        flit_seq_q <= stream.seq;
        flit_idx_q <= stream.idx;
      end else begin
        next_known_q <= stream.count != '0;
        next_q <= stream.seq + seq_t'(stream.count);
        in_flit_q <= 1'b0;
      end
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
      a_start_in_order : assert (start_in_order);
      a_beat_in_order : assert (beat_in_order);
    end
  end

  // Reach gaps of each reason and a wrapped sequence
  always_comb begin
    if (rst_n) begin
      c_gap_lost : cover (starts && stream.kind == STREAM_GAP && stream.reason == GAP_LOST);
      c_gap_overflow : cover (starts && stream.kind == STREAM_GAP && stream.reason == GAP_OVERFLOW);
      c_gap_realign : cover (starts && stream.kind == STREAM_GAP && stream.reason == GAP_REALIGN);
      c_two_flits :
      cover (starts && stream.kind == STREAM_FLIT && next_known_q && in_flit_q == 1'b0 &&
                           flit_idx_q == 2'd3);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_start_in_order :
  assert property (starts && next_known_q |-> stream.seq == next_q);
  a_beat_in_order :
  assert property (stream.valid && stream.kind == STREAM_FLIT && stream.idx != 2'd0 |->
                   in_flit_q && stream.seq == flit_seq_q && stream.idx == flit_idx_q + 2'd1);
  a_marker_between :
  assert property (stream.valid && stream.kind == STREAM_GAP |-> !in_flit_q);
`endif

endmodule
