// =============================================================================
// tb_event_sum.sv : event sum checker at a hart count off the group size
// =============================================================================

module tb_event_sum #(
    parameter int unsigned N = 3,
    parameter int unsigned W = 2
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned SUM_W = W + $clog2(N + 1);

  logic [N-1:0][W-1:0] value_q;
  logic [SUM_W-1:0]    sum;
  logic [SUM_W-1:0]    expected_q [2];
  logic [1:0]          primed_q;

  pt_event_sum #(
      .N(N),
      .W(W)
  ) u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(value_q),
      .sum_o  (sum)
  );

  // Random values and the sum they must give two cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q       <= '0;
      expected_q[0] <= '0;
      expected_q[1] <= '0;
      primed_q      <= '0;
    end else begin
      logic [SUM_W-1:0] total;
      total = '0;
      for (int unsigned hart = 0; hart < N; hart++) begin
        total += SUM_W'(value_q[hart]);
        value_q[hart] <= W'($urandom);
      end
      expected_q[0] <= total;
      expected_q[1] <= expected_q[0];
      primed_q      <= {primed_q[0], 1'b1};

      if (primed_q[1] && (sum !== expected_q[1])) begin
        $error("event sum of %0d harts is %0d, expected %0d", N, sum, expected_q[1]);
      end
    end
  end

endmodule
