// Release progress proof

module blm_stream_rebuild_progress_fv
  import blm_pkg::*;
  import blm_fv_pkg::*;
#(
    parameter int unsigned Bound = 8
) (
    input logic    clk,
    input logic    rst_n,
    input choice_t choose
);

  localparam int unsigned WaitW = $clog2(Bound + 1) + 1;

  logic                flush;
  stream_t             stream;
  choice_t             choose_unpaused;
  logic                expect_bound;
  logic                pending;
  logic    [WaitW-1:0] wait_q;
  seq_t                wait_seq_q;

  // Keep the checker from pausing the release
  always_comb begin
    choose_unpaused = choose;
    choose_unpaused.pause = 1'b0;
  end

  blm_stream_rebuild_bench #(
      .RateLimit(1'b1)
  ) u_bench (
      .clk                (clk),
      .rst_n              (rst_n),
      .choose             (choose_unpaused),
      .watch              ('0),
      .flush              (flush),
      .rebuild_host_stream(stream)
  );

  // Find a slot bound to E while its release has not started
  always_comb begin
    expect_bound = 1'b0;
    for (int unsigned index = 0; index < HoldSlots; index++) begin
      if (u_bench.u_dut.slot_bound[index] &&
          u_bench.u_dut.slot_tag[index] == u_bench.u_dut.expect_q[TagW-1:0]) begin
        expect_bound = 1'b1;
      end
    end
  end

  assign pending = u_bench.u_dut.seeded_q && expect_bound && !u_bench.u_dut.release_active_q;

  // Count the cycles that one position E stays pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      wait_seq_q <= '0;
    end else begin
      wait_seq_q <= u_bench.u_dut.expect_q;
      if (flush || !pending) begin
        wait_q <= '0;
      end else if (wait_q != '0 && u_bench.u_dut.expect_q != wait_seq_q) begin
        wait_q <= WaitW'(1);
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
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
      a_release_within : assert (wait_q < WaitW'(Bound));
    end
  end

  // Reach a wait of four cycles
  always_comb begin
    if (rst_n) begin
      c_long_wait : cover (wait_q == WaitW'(4));
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No position E stays bound and unreleased for Bound cycles
  property p_release_within;
    not (pending && !flush ##1
        (pending && !flush && $stable(
        u_bench.u_dut.expect_q
    )) [* Bound - 1]);
  endproperty

  a_release_within :
  assert property (p_release_within);
`endif

endmodule
