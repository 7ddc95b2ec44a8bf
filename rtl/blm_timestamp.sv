// Free-running timestamp

module blm_timestamp #(
    parameter int unsigned Width = blm_pkg::TsW
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic [Width-1:0] count,
    output logic [Width-1:0] count_before
);

  localparam int unsigned HalfW = Width / 2;
  localparam logic [HalfW-1:0] LowBeforeWrap = {{(HalfW - 1) {1'b1}}, 1'b0};

  logic carry_q;

  // Step the upper half on a carry flagged one cycle early
  // No full-width adder then sits in one cycle, and the count stays exact across the wrap of
  // the lower half.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count   <= '0;
      carry_q <= 1'b0;
    end else begin
      count[HalfW-1:0] <= count[HalfW-1:0] + HalfW'(1);
      carry_q          <= count[HalfW-1:0] == LowBeforeWrap;
      if (carry_q) begin
        count[Width-1:HalfW] <= count[Width-1:HalfW] + (Width - HalfW)'(1);
      end
    end
  end

  // Keep the count of the cycle before
  always_ff @(posedge clk) begin
    count_before <= count;
  end

endmodule
