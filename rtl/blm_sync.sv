// Reset synchronizer

module blm_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  if (STAGES < 2) begin : g_bad_stages
    $error("blm_sync: STAGES %0d is below 2", STAGES);
  end

`ifdef SYNTHESIS
  logic [STAGES-1:0] stage_n;

  // Chain library flops so that each data pin takes the previous QN with no gate between. Even
  // stages are set and odd stages cleared by rst_n, so the stored values alternate along the chain
  // and the equivalence check finds the same cells in the netlist as in the RTL.
  DFFASRHQNx1_ASAP7_75t_R u_first (
      .CLK   (clk),
      .D     (1'b0),
      .RESETN(1'b1),
      .SETN  (rst_n),
      .QN    (stage_n[0])
  );

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_stage
    if (stage % 2 == 0) begin : g_set
      DFFASRHQNx1_ASAP7_75t_R u_flop (
          .CLK   (clk),
          .D     (stage_n[stage-1]),
          .RESETN(1'b1),
          .SETN  (rst_n),
          .QN    (stage_n[stage])
      );
    end else begin : g_clear
      DFFASRHQNx1_ASAP7_75t_R u_flop (
          .CLK   (clk),
          .D     (stage_n[stage-1]),
          .RESETN(rst_n),
          .SETN  (1'b1),
          .QN    (stage_n[stage])
      );
    end
  end

  // Take the last stage's stored value, which ends high after an even number of stages
  if (STAGES % 2 == 0) begin : g_even
    assign rst_sync_n = !stage_n[STAGES-1];
  end else begin : g_odd
    assign rst_sync_n = stage_n[STAGES-1];
  end
`else
  logic [STAGES-1:0] stage_q;

  // Assert at once, release after STAGES rising edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = stage_q[STAGES-1];
`endif

endmodule
