// =============================================================================
// fv_err_merge.sv : error merge against a one-slot-per-source reference
// =============================================================================

`include "pt_assert.svh"

module fv_err_merge
  import pt_pkg::*;
#(
  parameter int unsigned N = 3
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic    [N-1:0]  err_valid_i,
  input  pt_err_t [N-1:0]  err_i,
  input  logic             err_ready_i
);
  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic             err_valid;
  pt_err_t          err;
  logic             err_lost;
  logic    [N-1:0]  err_lost_each;

  pt_err_merge #(
    .N (N)
  ) u_merge (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .err_valid_i     (err_valid_i),
    .err_i           (err_i),
    .err_valid_o     (err_valid),
    .err_ready_i     (err_ready_i),
    .err_o           (err),
    .err_lost_o      (err_lost),
    .err_lost_each_o (err_lost_each)
  );

  // ---------------------------------------------------------------------------
  // Reference slots
  // ---------------------------------------------------------------------------
  // Each source puts its own index in the hart field, so that a report that
  // leaves names its source.
  logic    [N-1:0]             model_pending_q;
  pt_err_t [N-1:0]             model_held_q;
  logic    [N-1:0][WAIT_W-1:0] wait_q;
  logic                        take;
  logic    [N-1:0]             left;
  logic    [N-1:0]             full;

  assign take = err_valid && err_ready_i;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      left[i] = take && err.hart == 4'(i);
      full[i] = model_pending_q[i] && !left[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_pending_q <= '0;
      wait_q          <= '0;
    end else begin
      model_pending_q <= (model_pending_q & ~left) | err_valid_i;
      for (int unsigned i = 0; i < N; i++) begin
        if (!model_pending_q[i] || left[i]) begin
          wait_q[i] <= '0;
        end else if (take && wait_q[i] != WAIT_W'(N)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < N; i++) begin
      if (err_valid_i[i] && !full[i]) begin
        model_held_q[i] <= err_i[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic valid_matches;
  logic leaves_pending;
  logic leaves_intact;
  logic lost_matches;
  logic lost_each_matches;
  logic wait_bounded;

  assign valid_matches  = err_valid == (model_pending_q != '0);
  assign leaves_pending = !err_valid || (err.hart < 4'(N) && model_pending_q[err.hart]);
  assign leaves_intact  = !err_valid || err == model_held_q[err.hart];
  assign lost_matches      = err_lost == ((err_valid_i & full) != '0);
  assign lost_each_matches = err_lost_each == (err_valid_i & full);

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

  // Report fields kept small: the source index, one kind bit and one info bit
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    for (int unsigned i = 0; i < N; i++) begin
      assume (err_i[i].hart == 4'(i));
      assume (err_i[i].kind inside {ERR_NONE, ERR_L1_PARITY});
      assume (err_i[i].info[55:1] == '0);
    end
    if (rst_ni) begin
      assert (valid_matches);
      assert (leaves_pending);
      assert (leaves_intact);
      assert (lost_matches);
      assert (lost_each_matches);
      assert (wait_bounded);
    end
  end
`else
  `PT_ASSERT(merge_valid_matches, valid_matches)
  `PT_ASSERT(merge_leaves_pending, leaves_pending)
  `PT_ASSERT(merge_leaves_intact, leaves_intact)
  `PT_ASSERT(merge_lost_matches, lost_matches)
  `PT_ASSERT(merge_lost_each_matches, lost_each_matches)
  `PT_ASSERT(merge_wait_bounded, wait_bounded)
`endif
endmodule
