// =============================================================================
// pt_rr_pick.sv : round-robin arbiter built on prefix ORs
// =============================================================================

`include "pt_assert.svh"

module pt_rr_pick #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         advance_i,
    output logic [N-1:0] grant_o
);

  // The pointer is kept as the mask of requesters above the last grant. The
  // lowest requester above the pointer and the lowest overall are found side
  // by side with prefix ORs in log2(N) steps, and the test for any requester
  // above the pointer only picks between them, so no carry chain and no
  // reduction lies ahead of the prefix ORs.
  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] below_masked;
  logic [N-1:0] below_plain;
  logic         use_masked;

  function automatic logic [N-1:0] any_below(input logic [N-1:0] bits);
    logic [N-1:0] acc;
    acc = bits << 1;
    for (int unsigned step = 1; step < N; step *= 2) begin
      acc |= acc << step;
    end
    return acc;
  endfunction

  assign masked       = req_i & mask_q;
  assign below_masked = any_below(masked);
  assign below_plain  = any_below(req_i);
  assign use_masked   = masked != '0;
  assign grant_o      = use_masked ? masked & ~below_masked : req_i & ~below_plain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && req_i != '0) begin
      mask_q <= use_masked ? below_masked : below_plain;
    end
  end

  `PT_ASSERT_ONEHOT0(rr_pick_onehot, grant_o)
  `PT_ASSERT(rr_pick_in_req, (grant_o & ~req_i) == '0)
  `PT_ASSERT(rr_pick_when_req, req_i != '0 |-> grant_o != '0)

endmodule
