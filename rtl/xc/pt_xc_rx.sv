// =============================================================================
// pt_xc_rx.sv : receive buffers and credit return
// =============================================================================

`include "pt_assert.svh"

module pt_xc_rx
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic clk_i,
  // The reset also disables the assertions, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Receive link
  input  logic                 xc_rx_valid_i,
  input  logic [XC_FLIT_W-1:0] xc_rx_flit_i,
  input  logic                 xc_rx_vc_i,
  input  logic                 xc_rx_head_i,
  input  logic                 xc_rx_tail_i,
  output logic [          1:0] xc_rx_credit_o,

  // Flits of each virtual channel, in order
  output logic [1:0]                pop_valid_o,
  input  logic [1:0]                pop_ready_i,
  output logic [1:0][XC_FLIT_W-1:0] pop_flit_o,
  output logic [1:0]                pop_head_o,
  output logic [1:0]                pop_tail_o,

  // Flits held in the ACK channel buffer
  output logic [$clog2(XC_RX_DEPTH + 1)-1:0] ack_count_o
);

  typedef struct packed {
    logic [XC_FLIT_W-1:0] flit;
    logic                 head;
    logic                 tail;
  } rx_entry_t;

  localparam int unsigned COUNT_W = $clog2(XC_RX_DEPTH + 1);

  rx_entry_t                  push_entry;
  logic      [1:0]            push_ready;
  rx_entry_t [1:0]            pop_entry;
  logic      [1:0][COUNT_W-1:0] count;
  logic      [1:0]            credit_q;

  assign push_entry.flit = xc_rx_flit_i;
  assign push_entry.head = xc_rx_head_i;
  assign push_entry.tail = xc_rx_tail_i;

  // ===========================================================================
  // One buffer per virtual channel
  // ===========================================================================
  for (genvar vc = 0; vc < 2; vc++) begin : g_vc
    pt_fifo #(
      .DEPTH (XC_RX_DEPTH),
      .T     (rx_entry_t)
    ) u_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (1'b0),
      .push_valid_i (xc_rx_valid_i && xc_rx_vc_i == 1'(vc)),
      .push_ready_o (push_ready[vc]),
      .push_i       (push_entry),
      .pop_valid_o  (pop_valid_o[vc]),
      .pop_ready_i  (pop_ready_i[vc]),
      .pop_o        (pop_entry[vc]),
      .count_o      (count[vc])
    );

    assign pop_flit_o[vc] = pop_entry[vc].flit;
    assign pop_head_o[vc] = pop_entry[vc].head;
    assign pop_tail_o[vc] = pop_entry[vc].tail;
  end

  // ===========================================================================
  // Credits, one per flit that leaves a buffer
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= pop_valid_o & pop_ready_i;
    end
  end

  assign xc_rx_credit_o = credit_q;
  assign ack_count_o    = count[XC_VC_ACK];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A flit arrives only with a credit, so a buffer never overflows
  `PT_ASSERT(rx_no_overflow, xc_rx_valid_i |-> push_ready[xc_rx_vc_i])
  `PT_ASSERT_KNOWN(rx_valid_known, xc_rx_valid_i)
  `PT_ASSERT_KNOWN(rx_credit_known, xc_rx_credit_o)
  `PT_ASSERT(rx_count_bound, count[0] <= COUNT_W'(XC_RX_DEPTH) && count[1] <= COUNT_W'(XC_RX_DEPTH))
  `PT_ASSERT_STABLE(rx_req_stable, pop_valid_o[0], pop_ready_i[0], pop_entry[0])
  `PT_ASSERT_STABLE(rx_ack_stable, pop_valid_o[1], pop_ready_i[1], pop_entry[1])

  `PT_COVER(rx_req_full, count[0] == COUNT_W'(XC_RX_DEPTH))
  `PT_COVER(rx_ack_full, count[1] == COUNT_W'(XC_RX_DEPTH))

endmodule
