// =============================================================================
// pt_err_merge.sv : merges error reports, one per cycle
// =============================================================================

`include "pt_assert.svh"

module pt_err_merge
  import pt_pkg::*;
#(
  parameter int unsigned N = 3
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic    [N-1:0]     err_valid_i,
  input  pt_err_t [N-1:0]     err_i,
  output logic                err_valid_o,
  input  logic                err_ready_i,
  output pt_err_t             err_o,
  output logic                err_lost_o,
  output logic    [N-1:0]     err_lost_each_o
);

  localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1;

  // The grant index is not needed beside the one-hot grant
  logic unused_index;

  // One pending report per source; a report that meets a full buffer is lost
  logic    [N-1:0] pending_q;
  pt_err_t [N-1:0] held_q;
  logic    [N-1:0] grant;
  logic [IDX_W-1:0] grant_index;
  logic            take;

  pt_rr_arb #(
    .N (N)
  ) u_arb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (pending_q),
    .advance_i     (take),
    .grant_o       (grant),
    .grant_index_o (grant_index)
  );

  assign err_valid_o = pending_q != '0;

  always_comb begin
    err_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) begin
        err_o = held_q[i];
      end
    end
  end

  assign take        = err_valid_o && err_ready_i;
  assign unused_index = ^grant_index;
  assign err_lost_each_o = err_valid_i & pending_q & ~(take ? grant : '0);
  assign err_lost_o      = err_lost_each_o != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~(take ? grant : '0)) | err_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < N; i++) begin
      if (err_valid_i[i] && !(pending_q[i] && !(take && grant[i]))) begin
        held_q[i] <= err_i[i];
      end
    end
  end

  `PT_ASSERT_KNOWN(err_merge_valid_known, err_valid_o)

endmodule
