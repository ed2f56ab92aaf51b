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

  // The pointer is kept as the mask of requesters above the last grant. Both
  // the lowest requester and the next mask come from one prefix OR in log2(N)
  // steps, so no carry chain lies between the requests and the registers.
  logic [N-1:0] mask_q;
  logic [N-1:0] pool;
  logic [N-1:0] below;

  assign pool = (req_i & mask_q) != '0 ? req_i & mask_q : req_i;

  pt_prefix_or #(
      .N(N)
  ) u_below (
      .bits_i (pool),
      .below_o(below)
  );

  assign grant_o = pool & ~below;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && req_i != '0) begin
      mask_q <= below;
    end
  end

  `PT_ASSERT_ONEHOT0(rr_pick_onehot, grant_o)
  `PT_ASSERT(rr_pick_in_req, (grant_o & ~req_i) == '0)
  `PT_ASSERT(rr_pick_when_req, req_i != '0 |-> grant_o != '0)

endmodule
