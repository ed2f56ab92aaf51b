// =============================================================================
// pt_xc.sv : inter-cluster link unit
// =============================================================================

`include "pt_assert.svh"

module pt_xc
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic       clk_i,
  // The reset also disables the assertions, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic [2:0] cluster_id_i,

  // Transmit link
  output logic                 xc_tx_valid_o,
  output logic [XC_FLIT_W-1:0] xc_tx_flit_o,
  output logic                 xc_tx_vc_o,
  output logic                 xc_tx_head_o,
  output logic                 xc_tx_tail_o,
  input  logic [          1:0] xc_tx_credit_i,

  // Receive link
  input  logic                 xc_rx_valid_i,
  input  logic [XC_FLIT_W-1:0] xc_rx_flit_i,
  input  logic                 xc_rx_vc_i,
  input  logic                 xc_rx_head_i,
  input  logic                 xc_rx_tail_i,
  output logic [          1:0] xc_rx_credit_o,

  // Requests of this cluster waiting for a REQ, from pt_sd_dist
  input  logic [       SLOTS-1:0][MAX_CLUSTERS-1:0] req_pend_i,
  output logic                                      req_take_valid_o,
  input  logic                                      req_take_ready_i,
  output logic [      SLOT_W-1:0]                   req_take_slot_o,
  output logic [             2:0]                   req_take_cluster_o,
  input  logic [       SEQ_W-1:0]                   req_seq_i,
  input  logic [             3:0]                   req_origin_i,
  input  logic [      ACT_IX_W:0]                   req_count_i,
  input  logic [HARTS_PER_CL-1:0]                   req_harts_i,
  output logic                                      req_hold_valid_o,
  output logic [      SLOT_W-1:0]                   req_hold_slot_o,
  input  logic                                      req_cancel_valid_i,
  input  logic [      SLOT_W-1:0]                   req_cancel_slot_i,

  // Payload RAM reads for REQ actions, granted by pt_sd_dist, data a cycle later
  output logic                      act_rd_valid_o,
  input  logic                      act_rd_grant_i,
  output logic       [  SLOT_W-1:0] act_rd_slot_o,
  output logic       [ACT_IX_W-1:0] act_rd_index_o,
  input  pt_action_t                act_rd_i,

  // ACKs and HELLOs that resolve requests of this cluster
  output logic                      res_valid_o,
  input  logic                      res_ready_i,
  output logic [        SLOT_W-1:0] res_slot_o,
  output logic [         SEQ_W-1:0] res_seq_o,
  output logic [               2:0] res_cluster_o,
  output logic [2*HARTS_PER_CL-1:0] res_word_o,
  output logic                      hello_valid_o,
  output logic [               2:0] hello_cluster_o,

  // Remote-origin requests, dispatched by pt_sd_dist
  output logic                      rmt_valid_o,
  input  logic                      rmt_ready_i,
  output pt_sd_req_t                rmt_o,
  input  logic                      rmt_rd_valid_i,
  output logic                      rmt_rd_ready_o,
  input  logic       [  SLOT_W-1:0] rmt_rd_ctx_i,
  input  logic       [ACT_IX_W-1:0] rmt_rd_index_i,
  output pt_action_t                rmt_rd_o,
  input  logic                      rmt_ack_valid_i,
  output logic                      rmt_ack_ready_o,
  input  logic [        SLOT_W-1:0] rmt_ack_ctx_i,
  input  logic [2*HARTS_PER_CL-1:0] rmt_ack_word_i,

  // Error log and event
  output logic    err_valid_o,
  input  logic    err_ready_i,
  output pt_err_t err_o,
  output logic    late_ack_o
);

  // Ports only, until the unit is filled in
  assign xc_tx_valid_o      = 1'b0;
  assign xc_tx_flit_o       = '0;
  assign xc_tx_vc_o         = 1'b0;
  assign xc_tx_head_o       = 1'b0;
  assign xc_tx_tail_o       = 1'b0;
  assign xc_rx_credit_o     = '0;
  assign req_take_valid_o   = 1'b0;
  assign req_take_slot_o    = '0;
  assign req_take_cluster_o = '0;
  assign req_hold_valid_o   = 1'b0;
  assign req_hold_slot_o    = '0;
  assign act_rd_valid_o     = 1'b0;
  assign act_rd_slot_o      = '0;
  assign act_rd_index_o     = '0;
  assign res_valid_o        = 1'b0;
  assign res_slot_o         = '0;
  assign res_seq_o          = '0;
  assign res_cluster_o      = '0;
  assign res_word_o         = '0;
  assign hello_valid_o      = 1'b0;
  assign hello_cluster_o    = '0;
  assign rmt_valid_o        = 1'b0;
  assign rmt_o              = '0;
  assign rmt_rd_ready_o     = 1'b0;
  assign rmt_rd_o           = '0;
  assign rmt_ack_ready_o    = 1'b1;
  assign err_valid_o        = 1'b0;
  assign err_o              = '0;
  assign late_ack_o         = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, cluster_id_i, xc_tx_credit_i, xc_rx_valid_i, xc_rx_flit_i, xc_rx_vc_i,
                           xc_rx_head_i, xc_rx_tail_i, req_pend_i, req_take_ready_i, req_seq_i,
                           req_origin_i, req_count_i, req_harts_i, req_cancel_valid_i,
                           req_cancel_slot_i, act_rd_grant_i, act_rd_i, res_ready_i, rmt_ready_i,
                           rmt_rd_valid_i, rmt_rd_ctx_i, rmt_rd_index_i, rmt_ack_valid_i,
                           rmt_ack_ctx_i, rmt_ack_word_i, err_ready_i};

endmodule
