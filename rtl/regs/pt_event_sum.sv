// =============================================================================
// pt_event_sum.sv : two-stage pipelined sum of per-hart event counts
// =============================================================================

`include "pt_assert.svh"

module pt_event_sum #(
    parameter  int unsigned N     = 16,
    parameter  int unsigned W     = 1,
    localparam int unsigned SUM_W = W + $clog2(N + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [    N-1:0][W-1:0] value_i,
    output logic [SUM_W-1:0]        sum_o
);

  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_W = W + $clog2(GROUP + 1);

  logic [GROUPS-1:0][GROUP_W-1:0] group_q;
  logic [ SUM_W-1:0]              sum_q;

  // Sums of four harts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        logic [GROUP_W-1:0] partial;
        partial = '0;
        for (int unsigned i = 0; i < GROUP; i++) begin
          if (g * GROUP + i < N) begin
            partial += GROUP_W'(value_i[g*GROUP+i]);
          end
        end
        group_q[g] <= partial;
      end
    end
  end

  // Sum over the cluster
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else begin
      logic [SUM_W-1:0] total;
      total = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        total += SUM_W'(group_q[g]);
      end
      sum_q <= total;
    end
  end

  assign sum_o = sum_q;

  `PT_STATIC_ASSERT(event_sum_fits, N <= 64)

endmodule
