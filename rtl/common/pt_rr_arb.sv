// =============================================================================
// pt_rr_arb.sv : round-robin arbiter, one grant per cycle
// =============================================================================

`include "pt_assert.svh"

module pt_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic [N-1:0]                req_i,
  input  logic                        advance_i,
  output logic [N-1:0]                grant_o,
  output logic [(N > 1 ? $clog2(N) : 1)-1:0] grant_index_o
);

  localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1;

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_plain;

  // Lowest requester above the last grant, else lowest overall
  assign masked_req  = req_i & mask_q;
  assign pick_masked = masked_req & (~masked_req + 1'b1);
  assign pick_plain  = req_i & (~req_i + 1'b1);
  assign grant_o     = masked_req != '0 ? pick_masked : pick_plain;

  // The grant is one-hot, so the index ORs positions instead of a priority chain
  always_comb begin
    grant_index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_index_o |= grant_o[i] ? IDX_W'(i) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Priority pointer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && req_i != '0) begin
      mask_q <= ~((grant_o << 1) - 1'b1);
    end
  end

  `PT_ASSERT_ONEHOT0(rr_grant_onehot, grant_o)
  `PT_ASSERT(rr_grant_in_req, (grant_o & ~req_i) == '0)
  `PT_ASSERT(rr_grant_when_req, req_i != '0 |-> grant_o != '0)

endmodule
