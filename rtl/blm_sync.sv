// Reset synchronizer

module blm_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [STAGES-1:0] stage_q;

  if (STAGES < 2) begin : g_bad_stages
    $error("blm_sync: STAGES %0d is below 2", STAGES);
  end

  // Assert at once, release after STAGES rising edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = stage_q[STAGES-1];

endmodule
