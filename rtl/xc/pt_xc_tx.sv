// =============================================================================
// pt_xc_tx.sv : transmit link, credits and channel choice
// =============================================================================

`include "pt_assert.svh"

module pt_xc_tx
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic clk_i,
  // The reset also disables the assertions, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Transmit link
  output logic                 xc_tx_valid_o,
  output logic [XC_FLIT_W-1:0] xc_tx_flit_o,
  output logic                 xc_tx_vc_o,
  output logic                 xc_tx_head_o,
  output logic                 xc_tx_tail_o,
  input  logic [          1:0] xc_tx_credit_i,

  // One-flit messages of the ACK channel
  input  logic                 ack_valid_i,
  output logic                 ack_ready_o,
  input  logic [XC_FLIT_W-1:0] ack_flit_i,

  // Flits of the REQ channel, a message at a time
  input  logic                 req_valid_i,
  output logic                 req_ready_o,
  input  logic [XC_FLIT_W-1:0] req_flit_i,
  input  logic                 req_head_i,
  input  logic                 req_tail_i
);

  localparam int unsigned CREDIT_W = $clog2(XC_RX_DEPTH + 1);

  logic [1:0][CREDIT_W-1:0] credit_q;
  logic [1:0][CREDIT_W-1:0] credit_d;
  logic [1:0]               has_credit;
  logic                     in_message_q;
  logic                     out_open_q;
  logic                     send_ack;
  logic                     send_req;
  logic [1:0]               sent;

  logic                     valid_q;
  logic [XC_FLIT_W-1:0]     flit_q;
  logic                     vc_q;
  logic                     head_q;
  logic                     tail_q;

  // ===========================================================================
  // Channel choice
  // ===========================================================================
  // An ACK goes first whenever it has a credit, also between the flits of a
  // REQ, so ACKs never wait for REQ credits. Framing is per channel.
  assign has_credit[XC_VC_REQ] = credit_q[XC_VC_REQ] != '0;
  assign has_credit[XC_VC_ACK] = credit_q[XC_VC_ACK] != '0;

  assign send_ack    = ack_valid_i && has_credit[XC_VC_ACK];
  assign send_req    = !send_ack && req_valid_i && has_credit[XC_VC_REQ];
  assign ack_ready_o = send_ack;
  assign req_ready_o = send_req;

  assign sent[XC_VC_REQ] = send_req;
  assign sent[XC_VC_ACK] = send_ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_message_q <= 1'b0;
    end else if (send_req) begin
      in_message_q <= !req_tail_i;
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================
  always_comb begin
    for (int unsigned vc = 0; vc < 2; vc++) begin
      credit_d[vc] = credit_q[vc] - CREDIT_W'(sent[vc]) + CREDIT_W'(xc_tx_credit_i[vc]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= {2{CREDIT_W'(XC_RX_DEPTH)}};
    end else begin
      credit_q <= credit_d;
    end
  end

  // ===========================================================================
  // Link register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      vc_q    <= 1'b0;
      head_q  <= 1'b0;
      tail_q  <= 1'b0;
    end else begin
      valid_q <= send_ack || send_req;
      vc_q    <= send_ack;
      head_q  <= send_ack || (send_req && req_head_i);
      tail_q  <= send_ack || (send_req && req_tail_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_ack || send_req) begin
      flit_q <= send_ack ? ack_flit_i : req_flit_i;
    end
  end

  assign xc_tx_valid_o = valid_q;
  assign xc_tx_flit_o  = flit_q;
  assign xc_tx_vc_o    = vc_q;
  assign xc_tx_head_o  = head_q;
  assign xc_tx_tail_o  = tail_q;

  // REQ message open on the link, for the framing check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
    end else if (valid_q && vc_q == XC_VC_REQ) begin
      out_open_q <= !tail_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(tx_valid_known, {xc_tx_valid_o, xc_tx_credit_i})
  `PT_ASSERT(tx_credit_bound, credit_d[0] <= CREDIT_W'(XC_RX_DEPTH) &&
                              credit_d[1] <= CREDIT_W'(XC_RX_DEPTH))
  `PT_ASSERT(tx_credit_used, !(sent[0] && !has_credit[0]) && !(sent[1] && !has_credit[1]))
  `PT_ASSERT(tx_message_order, send_req |-> req_head_i == !in_message_q)
  `PT_ASSERT_STABLE(tx_ack_stable, ack_valid_i, ack_ready_o, ack_flit_i)
  `PT_ASSERT_STABLE(tx_req_stable, req_valid_i, req_ready_o,
                    {req_flit_i, req_head_i, req_tail_i})

  // Framing per channel on the link
  `PT_ASSERT(tx_frame_req, xc_tx_valid_o && xc_tx_vc_o == XC_VC_REQ |->
                           xc_tx_head_o == !out_open_q)
  `PT_ASSERT(tx_frame_ack, xc_tx_valid_o && xc_tx_vc_o == XC_VC_ACK |->
                           xc_tx_head_o && xc_tx_tail_o)
  `PT_ASSERT(tx_ack_first, ack_valid_i && has_credit[XC_VC_ACK] |-> send_ack)

  `PT_COVER(tx_ack_inside_req, send_ack && in_message_q)
  `PT_COVER(tx_req_no_credit, req_valid_i && !has_credit[0])

endmodule
