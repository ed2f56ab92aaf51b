// =============================================================================
// pt_l2tlb_rsp.sv : walk result buffer with bypass and credit return
// =============================================================================

`include "pt_assert.svh"

module pt_l2tlb_rsp
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which lint reads as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Walker
    input  logic     rsp_valid_i,
    input  pt_fill_t rsp_i,
    output logic     credit_o,

    // Oldest result, the arriving one when the buffer is empty
    output logic     head_valid_o,
    output logic     head_held_o,
    output pt_fill_t head_o,
    input  logic     take_i
);

  localparam int unsigned PTR_W = WALK_RSP_BUF > 1 ? $clog2(WALK_RSP_BUF) : 1;
  localparam int unsigned CNT_W = $clog2(WALK_RSP_BUF + 1);

  pt_fill_t             entry_q   [WALK_RSP_BUF];
  logic     [PTR_W-1:0] read_q;
  logic     [PTR_W-1:0] write_q;
  logic     [CNT_W-1:0] count_q;
  logic                 credit_q;
  logic                 empty;
  logic                 push;
  logic                 pop;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return ptr == PTR_W'(WALK_RSP_BUF - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Head and bypass
  // ---------------------------------------------------------------------------
  assign empty        = count_q == '0;
  assign head_valid_o = !empty || rsp_valid_i;
  assign head_held_o  = !empty;
  assign head_o       = empty ? rsp_i : entry_q[read_q];

  assign push         = rsp_valid_i && !(empty && take_i);
  assign pop          = take_i && !empty;

  // ---------------------------------------------------------------------------
  // Pointers, count and credit
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= '0;
      write_q  <= '0;
      count_q  <= '0;
      credit_q <= 1'b0;
    end else begin
      if (push) begin
        write_q <= next_ptr(write_q);
      end
      if (pop) begin
        read_q <= next_ptr(read_q);
      end
      count_q  <= count_q + CNT_W'(push) - CNT_W'(pop);
      credit_q <= take_i;
    end
  end

  assign credit_o = credit_q;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // An arriving result is written even when it is taken on the bypass, which
  // keeps the slice's take decision off the enables of the data registers.
  // The entry at the write pointer is free whenever a result arrives.
  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      entry_q[write_q] <= rsp_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `PT_STATIC_ASSERT(rsp_buffer_not_empty, WALK_RSP_BUF >= 1)

  `PT_ASSERT(rsp_take_valid, take_i |-> head_valid_o)
  `PT_ASSERT(rsp_no_overflow, rsp_valid_i |-> count_q < CNT_W'(WALK_RSP_BUF))
  `PT_ASSERT(rsp_count_bound, count_q <= CNT_W'(WALK_RSP_BUF))
  `PT_ASSERT_KNOWN(rsp_valid_known, rsp_valid_i)
  `PT_ASSERT_KNOWN(rsp_credit_known, credit_o)

`ifdef PT_ASSERTIONS_ON
  // Results arrived less credits given back: every result held or taken
  // without its credit yet, never more than the walker was given
  int unsigned owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 0;
    end else begin
      owed_q <= owed_q + int'(rsp_valid_i) - int'(credit_o);
    end
  end

  `PT_ASSERT(rsp_credit_per_take, owed_q == int'(count_q) + int'(credit_q))
  `PT_ASSERT(rsp_walker_credit, owed_q <= WALK_RSP_BUF)
`endif

endmodule
