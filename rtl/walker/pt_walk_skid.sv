// =============================================================================
// pt_walk_skid.sv : walk request skid buffer of one hart
// =============================================================================

`include "pt_assert.svh"

module pt_walk_skid
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests from the hart's L2 slice
    input  logic         valid_i,
    output logic         ready_o,
    input  pt_walk_req_t req_i,

    // Slice epoch, registered at the top
    input logic [EPOCH_W-1:0] epoch_i,

    // Purge applied by the walker in this cycle
    input logic purge_i,

    // Oldest request. The stale mark is registered, and a head whose epoch
    // moves in this cycle is shown by the moved flag.
    output logic         head_valid_o,
    output pt_walk_req_t head_o,
    output logic         head_stale_o,
    output logic         epoch_moved_o,
    output logic         head_fill_right_o,
    input  logic         pop_i
);

  localparam int unsigned DEPTH = WALK_SKID;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // Entries stay in place and the pointers move, so that a pop touches no
  // request bits
  logic         [  DEPTH-1:0] valid_q;
  pt_walk_req_t [  DEPTH-1:0] req_q;
  logic         [  DEPTH-1:0] stale_q;
  logic         [  DEPTH-1:0] fill_right_q;
  logic         [  PTR_W-1:0] wr_ptr_q;
  logic         [  PTR_W-1:0] rd_ptr_q;
  logic         [EPOCH_W-1:0] epoch_prev_q;
  logic                       ready_q;

  logic                       head_valid_q;
  logic                       head_stale_q;

  logic                       push;
  logic                       epoch_changed;
  logic         [  DEPTH-1:0] valid_d;
  logic         [  DEPTH-1:0] stale_d;
  logic         [  PTR_W-1:0] rd_ptr_d;

  assign push          = valid_i && ready_q;
  assign epoch_changed = epoch_i != epoch_prev_q;
  assign rd_ptr_d      = rd_ptr_q + PTR_W'(pop_i);

  // A held request is stale once its slice's epoch moves, even if the count
  // later wraps back to the request's own value
  always_comb begin
    valid_d = valid_q;
    stale_d = epoch_changed ? '1 : stale_q;
    if (pop_i) begin
      valid_d[rd_ptr_q] = 1'b0;
    end
    if (push) begin
      valid_d[wr_ptr_q] = 1'b1;
      stale_d[wr_ptr_q] = req_i.epoch != epoch_i;
    end
  end

  // The head's valid and stale marks are registered as well, since they
  // start the acceptance and result arbitration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      stale_q      <= '0;
      fill_right_q <= '0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      head_valid_q <= 1'b0;
      head_stale_q <= 1'b0;
      epoch_prev_q <= '0;
      ready_q      <= 1'b1;
    end else begin
      valid_q      <= valid_d;
      stale_q      <= stale_d;
      rd_ptr_q     <= rd_ptr_d;
      head_valid_q <= valid_d[rd_ptr_d];
      head_stale_q <= stale_d[rd_ptr_d];
      epoch_prev_q <= epoch_i;
      ready_q      <= valid_d != '1;
      if (purge_i) begin
        fill_right_q <= '0;
      end
      if (push) begin
        fill_right_q[wr_ptr_q] <= !purge_i;
        wr_ptr_q               <= wr_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (push) begin
      req_q[wr_ptr_q] <= req_i;
    end
  end

  assign ready_o           = ready_q;
  assign head_valid_o      = head_valid_q;
  assign head_o            = req_q[rd_ptr_q];
  assign head_stale_o      = head_stale_q;
  assign epoch_moved_o     = epoch_changed;
  assign head_fill_right_o = fill_right_q[rd_ptr_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_STATIC_ASSERT(skid_depth, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
  `PT_ASSERT(skid_no_overflow, push |-> !valid_q[wr_ptr_q])
  `PT_ASSERT(skid_pop_head, pop_i |-> valid_q[rd_ptr_q])
  `PT_ASSERT(skid_ready_registered, ready_o == (valid_q != '1))
  `PT_ASSERT(skid_in_order, valid_q != '0 |-> valid_q[rd_ptr_q])
  `PT_ASSERT(skid_head_marks, head_valid_q == valid_q[rd_ptr_q]
                              && (!head_valid_q || head_stale_q == stale_q[rd_ptr_q]))
  `PT_ASSERT(skid_stale_marked, head_valid_o && head_o.epoch != epoch_i |-> head_stale_o || epoch_changed)
  `PT_ASSERT_STABLE(skid_req_stable, valid_i, ready_o, req_i)
  `PT_ASSERT_KNOWN(skid_head_known, head_valid_o ? head_o : '0)
  `PT_COVER(skid_full, valid_q == '1)
  `PT_COVER(skid_push_pop, push && pop_i)

endmodule
