// =============================================================================
// pt_errlog.sv : error log FIFO with lost-entry count
// =============================================================================

`include "pt_assert.svh"

module pt_errlog
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
  parameter  int unsigned N     = ERR_SRCS,
  parameter  int unsigned DEPTH  = ERRLOG_DEPTH,
  parameter  int unsigned LOST_W = 1,
  localparam int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Sources, one entry taken per cycle
  input  logic    [N-1:0] err_valid_i,
  output logic    [N-1:0] err_ready_o,
  input  pt_err_t [N-1:0] err_i,
  input  logic [LOST_W-1:0] err_lost_i,

  // Register side
  input  logic                pop_i,
  input  logic                lost_clear_i,
  output logic                head_valid_o,
  output pt_err_t             head_o,
  output logic    [CNT_W-1:0] count_o,
  output logic    [      7:0] lost_o
);

  localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1;

  logic [N-1:0]     grant;
  logic [IDX_W-1:0] grant_index;
  logic             take;
  logic             push_ready;
  logic [LOST_W:0]  lost_inc;
  logic [LOST_W:0]  lost_inc_q;
  logic [LOST_W+8:0] lost_sum;
  logic [7:0]       lost_q;

  // ---------------------------------------------------------------------------
  // Source arbitration
  // ---------------------------------------------------------------------------
  // Sources are never held off. An entry that meets a full log is taken and
  // counted as lost.
  pt_rr_arb #(
    .N(N)
  ) u_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (err_valid_i),
    .advance_i    (1'b1),
    .grant_o      (grant),
    .grant_index_o(grant_index)
  );

  assign err_ready_o = grant;
  assign take        = err_valid_i != '0;

  // ---------------------------------------------------------------------------
  // Log storage
  // ---------------------------------------------------------------------------
  pt_fifo #(
    .DEPTH(DEPTH),
    .T    (pt_err_t)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(take),
    .push_ready_o(push_ready),
    .push_i      (err_i[grant_index]),
    .pop_valid_o (head_valid_o),
    .pop_ready_i (pop_i),
    .pop_o       (head_o),
    .count_o     (count_o)
  );

  // ---------------------------------------------------------------------------
  // Lost-entry count, saturating
  // ---------------------------------------------------------------------------
  // Every lost report counts. The reports of one cycle are summed into a
  // register first, which keeps the wide sum and the saturating add apart.
  // A clear drops the sum in flight and keeps the reports of its own cycle.
  assign lost_inc = (LOST_W + 1)'(take && !push_ready) + (LOST_W + 1)'(err_lost_i);
  assign lost_sum = (LOST_W + 9)'(lost_q) + (LOST_W + 9)'(lost_inc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_inc_q <= '0;
      lost_q     <= '0;
    end else begin
      lost_inc_q <= lost_inc;
      if (lost_clear_i) begin
        lost_q <= '0;
      end else begin
        lost_q <= lost_sum[LOST_W+8:8] != '0 ? 8'hFF : lost_sum[7:0];
      end
    end
  end

  assign lost_o = lost_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `PT_ASSERT_ONEHOT0(errlog_one_taken, err_ready_o & err_valid_i)
  `PT_ASSERT(errlog_take_granted, take |-> (err_ready_o & err_valid_i) != '0)
  `PT_ASSERT(errlog_count_bound, count_o <= CNT_W'(DEPTH))
  `PT_ASSERT(errlog_pop_nonempty, pop_i |-> head_valid_o)
  `PT_ASSERT(errlog_irq_level, head_valid_o == (count_o != '0))
  `PT_ASSERT(errlog_lost_saturates, lost_q == 8'hFF && !lost_clear_i |=> lost_q == 8'hFF)
  `PT_ASSERT(errlog_lost_counts, !lost_clear_i && lost_q != 8'hFF
                                 |=> lost_q == 8'hFF || lost_q == $past(lost_q + 8'(lost_inc_q)))

endmodule
