// =============================================================================
// pt_l2tlb_answer.sv : answers to one L1 port, one per cycle
// =============================================================================

`include "pt_assert.svh"

module pt_l2tlb_answer
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which lint reads as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Answers made in S4, one per waiting miss entry
    input logic           [L1_MISSES-1:0] new_i,
    input pt_result_e     [L1_MISSES-1:0] new_result_i,
    input pt_tlb_entry_t                  new_entry_i,
    input pt_fault_info_t                 new_fault_i,

    output logic     fill_valid_o,
    output pt_fill_t fill_o,
    output logic     pending_o
);

  typedef struct packed {
    pt_result_e     result;
    pt_tlb_entry_t  entry;
    pt_fault_info_t fault;
  } answer_t;

  // One slot per miss entry: an entry has at most one miss outstanding, so a
  // slot is never written while it holds an answer.
  logic     [L1_MISSES-1:0] slot_valid_q;
  answer_t                  slot_q       [L1_MISSES];
  logic     [L1_MISSES-1:0] candidates;
  logic     [MISS_ID_W-1:0] pick;
  answer_t                  picked;
  logic                     out_valid_q;
  pt_fill_t                 out_q;

  assign candidates = slot_valid_q | new_i;

  always_comb begin
    pick = '0;
    for (int i = L1_MISSES - 1; i >= 0; i--) begin
      if (candidates[i]) begin
        pick = MISS_ID_W'(i);
      end
    end
  end

  always_comb begin
    if (slot_valid_q[pick]) begin
      picked = slot_q[pick];
    end else begin
      picked.result = new_result_i[pick];
      picked.entry  = new_entry_i;
      picked.fault  = new_fault_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < L1_MISSES; i++) begin
        if (candidates[i]) begin
          slot_valid_q[i] <= pick != MISS_ID_W'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < L1_MISSES; i++) begin
      if (new_i[i] && pick != MISS_ID_W'(i)) begin
        slot_q[i].result <= new_result_i[i];
        slot_q[i].entry  <= new_entry_i;
        slot_q[i].fault  <= new_fault_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      out_valid_q <= candidates != '0;
      if (candidates != '0) begin
        out_q.id     <= FILL_ID_W'(pick);
        out_q.result <= picked.result;
        out_q.entry  <= picked.entry;
        out_q.fault  <= picked.fault;
      end
    end
  end

  assign fill_valid_o = out_valid_q;
  assign fill_o       = out_q;
  assign pending_o    = slot_valid_q != '0 || out_valid_q;

  `PT_ASSERT(answer_no_double, (new_i & slot_valid_q) == '0)
  `PT_ASSERT_KNOWN(answer_valid_known, fill_valid_o)

endmodule
