// =============================================================================
// fv_rr_arb.sv : round-robin arbiter grant and fairness checks
// =============================================================================

`include "pt_assert.svh"

module fv_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic [N-1:0] req_i,
  input  logic         advance_i
);
  localparam int unsigned IDX_W  = N > 1 ? $clog2(N) : 1;
  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [N-1:0]     grant;
  logic [IDX_W-1:0] grant_index;

  pt_rr_arb #(
    .N (N)
  ) u_arb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (req_i),
    .advance_i     (advance_i),
    .grant_o       (grant),
    .grant_index_o (grant_index)
  );

  // ---------------------------------------------------------------------------
  // Advancing cycles each requester has waited through
  // ---------------------------------------------------------------------------
  // A requester that drops its request starts again from zero, so no
  // assumption on the requests or on advance_i is needed.
  logic [N-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || (advance_i && grant[i])) begin
          wait_q[i] <= '0;
        end else if (advance_i && wait_q[i] != WAIT_W'(N)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic grant_onehot;
  logic grant_in_req;
  logic grant_when_req;
  logic index_matches;
  logic wait_bounded;

  assign grant_onehot   = (grant & (grant - 1'b1)) == '0;
  assign grant_in_req   = (grant & ~req_i) == '0;
  assign grant_when_req = req_i == '0 || grant != '0;
  assign index_matches  = grant == '0 || grant == N'(1) << grant_index;

  always_comb begin
    wait_bounded = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      if (wait_q[i] >= WAIT_W'(N)) begin
        wait_bounded = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assert (grant_onehot);
      assert (grant_in_req);
      assert (grant_when_req);
      assert (index_matches);
      assert (wait_bounded);
    end
  end
`else
  `PT_ASSERT(rr_grant_onehot, grant_onehot)
  `PT_ASSERT(rr_grant_in_req, grant_in_req)
  `PT_ASSERT(rr_grant_when_req, grant_when_req)
  `PT_ASSERT(rr_index_matches, index_matches)
  `PT_ASSERT(rr_wait_bounded, wait_bounded)
`endif
endmodule
