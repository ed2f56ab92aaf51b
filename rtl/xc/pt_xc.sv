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
  input logic       cold_rst_ni,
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

  localparam int unsigned RX_COUNT_W = $clog2(XC_RX_DEPTH + 1);

  logic [1:0]                rx_valid;
  logic [1:0]                rx_ready;
  logic [1:0][XC_FLIT_W-1:0] rx_flit;
  logic [1:0]                rx_head;
  logic [1:0]                rx_tail;
  logic [RX_COUNT_W-1:0]     rx_ack_count;

  logic                 ack_valid;
  logic                 ack_ready;
  logic [XC_FLIT_W-1:0] ack_flit;
  logic                 req_valid;
  logic                 req_ready;
  logic [XC_FLIT_W-1:0] req_flit;
  logic                 req_head;
  logic                 req_tail;

  logic [MAX_CLUSTERS-1:0] up;
  logic [MAX_CLUSTERS-1:0] free;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0]             resend;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0][SLOT_W-1:0] tracker_slot;
  logic                    alloc_valid;
  logic [2:0]              alloc_cluster;
  logic [SLOT_W-1:0]       alloc_slot;
  logic                    alloc_tracker;
  logic                    alloc_seq_valid;
  logic [SEQ_W-1:0]        alloc_seq;

  logic                    hello_wait;
  logic                    hello_seen_q;
  logic [RX_COUNT_W-1:0]   hello_ahead_q;
  logic                    hello_first;
  logic                    ack_pop;
  logic                    hello_go;
  logic                    take_hold;
  logic [2:0]              hello_cluster;
  logic                    hello_again;
  logic                    track_busy;

  logic                    awake_q;
  logic                    life_q;
  logic [XC_GEN_W-1:0]     gen_q;
  logic                    gen_valid;

  // ===========================================================================
  // Link generation
  // ===========================================================================
  // Only the cold reset clears the generation, and it steps once in the
  // second cycle after each release of the block's reset. The cluster reset
  // reaches life_q as data and can leave it metastable for a cycle, which is
  // harmless because awake_q then holds the step off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge cold_rst_ni) begin
    if (!cold_rst_ni) begin
      life_q <= 1'b0;
      gen_q  <= '0;
    end else begin
      life_q <= awake_q;
      if (awake_q && !life_q) begin
        gen_q <= gen_q + 1'b1;
      end
    end
  end

  assign gen_valid = awake_q && life_q;

  // ===========================================================================
  // Link
  // ===========================================================================
  pt_xc_rx u_rx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .xc_rx_valid_i  (xc_rx_valid_i),
    .xc_rx_flit_i   (xc_rx_flit_i),
    .xc_rx_vc_i     (xc_rx_vc_i),
    .xc_rx_head_i   (xc_rx_head_i),
    .xc_rx_tail_i   (xc_rx_tail_i),
    .xc_rx_credit_o (xc_rx_credit_o),
    .pop_valid_o    (rx_valid),
    .pop_ready_i    (rx_ready),
    .pop_flit_o     (rx_flit),
    .pop_head_o     (rx_head),
    .pop_tail_o     (rx_tail),
    .ack_count_o    (rx_ack_count)
  );

  pt_xc_tx u_tx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .xc_tx_valid_o  (xc_tx_valid_o),
    .xc_tx_flit_o   (xc_tx_flit_o),
    .xc_tx_vc_o     (xc_tx_vc_o),
    .xc_tx_head_o   (xc_tx_head_o),
    .xc_tx_tail_o   (xc_tx_tail_o),
    .xc_tx_credit_i (xc_tx_credit_i),
    .ack_valid_i    (ack_valid),
    .ack_ready_o    (ack_ready),
    .ack_flit_i     (ack_flit),
    .req_valid_i    (req_valid),
    .req_ready_o    (req_ready),
    .req_flit_i     (req_flit),
    .req_head_i     (req_head),
    .req_tail_i     (req_tail)
  );

  // ===========================================================================
  // Requests of this cluster
  // ===========================================================================
  pt_xc_send u_send (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cluster_id_i      (cluster_id_i),
    .gen_valid_i       (gen_valid),
    .gen_i             (gen_q),
    .up_i              (up),
    .free_i            (free),
    .resend_i          (resend),
    .tracker_slot_i    (tracker_slot),
    .again_valid_i     (hello_again),
    .again_cluster_i   (hello_cluster),
    .alloc_valid_o     (alloc_valid),
    .alloc_cluster_o   (alloc_cluster),
    .alloc_slot_o      (alloc_slot),
    .alloc_tracker_i   (alloc_tracker),
    .alloc_seq_valid_o (alloc_seq_valid),
    .alloc_seq_o       (alloc_seq),
    .answer_wait_i     (take_hold),
    .pend_i            (req_pend_i),
    .take_valid_o      (req_take_valid_o),
    .take_ready_i      (req_take_ready_i),
    .take_slot_o       (req_take_slot_o),
    .take_cluster_o    (req_take_cluster_o),
    .seq_i             (req_seq_i),
    .origin_i          (req_origin_i),
    .count_i           (req_count_i),
    .harts_i           (req_harts_i),
    .hold_valid_o      (req_hold_valid_o),
    .hold_slot_o       (req_hold_slot_o),
    .act_rd_valid_o    (act_rd_valid_o),
    .act_rd_grant_i    (act_rd_grant_i),
    .act_rd_slot_o     (act_rd_slot_o),
    .act_rd_index_o    (act_rd_index_o),
    .act_rd_i          (act_rd_i),
    .flit_valid_o      (req_valid),
    .flit_ready_i      (req_ready),
    .flit_o            (req_flit),
    .flit_head_o       (req_head),
    .flit_tail_o       (req_tail)
  );

  pt_xc_track u_track (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cluster_id_i      (cluster_id_i),
    .gen_valid_i       (gen_valid),
    .gen_i             (gen_q),
    .rx_valid_i        (rx_valid[XC_VC_ACK]),
    .rx_ready_o        (rx_ready[XC_VC_ACK]),
    .rx_hold_i         (hello_first),
    .rx_flit_i         (rx_flit[XC_VC_ACK]),
    .rx_head_i         (rx_head[XC_VC_ACK]),
    .rx_tail_i         (rx_tail[XC_VC_ACK]),
    .alloc_valid_i     (alloc_valid),
    .alloc_cluster_i   (alloc_cluster),
    .alloc_slot_i      (alloc_slot),
    .alloc_tracker_o   (alloc_tracker),
    .alloc_seq_valid_i (alloc_seq_valid),
    .alloc_seq_i       (alloc_seq),
    .up_o              (up),
    .free_o            (free),
    .resend_o          (resend),
    .tracker_slot_o    (tracker_slot),
    .cancel_valid_i    (req_cancel_valid_i),
    .cancel_slot_i     (req_cancel_slot_i),
    .hello_valid_i     (hello_go),
    .hello_cluster_i   (hello_cluster),
    .busy_o            (track_busy),
    .res_valid_o       (res_valid_o),
    .res_ready_i       (res_ready_i),
    .res_slot_o        (res_slot_o),
    .res_seq_o         (res_seq_o),
    .res_cluster_o     (res_cluster_o),
    .res_word_o        (res_word_o),
    .err_valid_o       (err_valid_o),
    .err_ready_i       (err_ready_i),
    .err_o             (err_o),
    .late_ack_o        (late_ack_o)
  );

  // ===========================================================================
  // HELLO
  // ===========================================================================
  // A HELLO counts the ACK channel flits buffered in its first cycle at the
  // head of the REQ channel and lets only those pass. It then holds the ACK
  // channel and the REQ takes, and waits only for the last matched ACK to
  // reach the distributor, which would otherwise send again a REQ that the
  // ACK has resolved. A HELLO_ACK left behind the HELLO of its own cluster
  // costs one more HELLO, as when the fabric delivers it late. A HELLO from
  // a cluster whose HELLO_ACK is still awaited is answered by HELLO too,
  // because this cluster's own HELLO may have been lost in that reset. A
  // timeout in the HELLO's cycle is taken by the trackers as coming first.
  assign ack_pop = rx_valid[XC_VC_ACK] && rx_ready[XC_VC_ACK];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hello_seen_q  <= 1'b0;
      hello_ahead_q <= '0;
    end else begin
      hello_seen_q <= hello_wait && !hello_go;
      if (hello_wait && !hello_seen_q) begin
        hello_ahead_q <= rx_ack_count - RX_COUNT_W'(ack_pop);
      end else if (ack_pop && hello_ahead_q != '0) begin
        hello_ahead_q <= hello_ahead_q - 1'b1;
      end
    end
  end

  assign hello_first     = hello_seen_q && hello_ahead_q == '0;
  assign hello_go        = hello_first && !track_busy;
  assign take_hold       = track_busy || hello_first;
  assign hello_again     = hello_go && !up[hello_cluster];
  assign hello_valid_o   = hello_go;
  assign hello_cluster_o = hello_cluster;

  // ===========================================================================
  // Requests of other clusters
  // ===========================================================================
  pt_xc_recv u_recv (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cluster_id_i    (cluster_id_i),
    .rx_valid_i      (rx_valid[XC_VC_REQ]),
    .rx_ready_o      (rx_ready[XC_VC_REQ]),
    .rx_flit_i       (rx_flit[XC_VC_REQ]),
    .rx_head_i       (rx_head[XC_VC_REQ]),
    .rx_tail_i       (rx_tail[XC_VC_REQ]),
    .hello_wait_o    (hello_wait),
    .hello_cluster_o (hello_cluster),
    .hello_i         (hello_go),
    .rmt_valid_o     (rmt_valid_o),
    .rmt_ready_i     (rmt_ready_i),
    .rmt_o           (rmt_o),
    .rmt_rd_valid_i  (rmt_rd_valid_i),
    .rmt_rd_ready_o  (rmt_rd_ready_o),
    .rmt_rd_ctx_i    (rmt_rd_ctx_i),
    .rmt_rd_index_i  (rmt_rd_index_i),
    .rmt_rd_o        (rmt_rd_o),
    .rmt_ack_valid_i (rmt_ack_valid_i),
    .rmt_ack_ready_o (rmt_ack_ready_o),
    .rmt_ack_ctx_i   (rmt_ack_ctx_i),
    .rmt_ack_word_i  (rmt_ack_word_i),
    .ack_valid_o     (ack_valid),
    .ack_ready_i     (ack_ready),
    .ack_flit_o      (ack_flit)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(xc_link_known, {xc_tx_valid_o, xc_rx_credit_o, req_take_valid_o, res_valid_o,
                                   rmt_valid_o, hello_valid_o})
  `PT_ASSERT(xc_hello_alone, hello_valid_o |-> !res_valid_o && !alloc_valid && !ack_pop)
  `PT_ASSERT(xc_hello_seen, hello_seen_q |-> hello_wait)
  `PT_ASSERT(xc_hello_holds, hello_first |-> !ack_pop && !req_take_valid_o)
  `PT_ASSERT(xc_hello_ahead, hello_seen_q |-> hello_ahead_q <= rx_ack_count)
  `PT_ASSERT(xc_hello_next, hello_first && track_busy && res_ready_i |=> hello_go)
  `PT_ASSERT(xc_hello_peer, hello_valid_o |-> hello_cluster_o != cluster_id_i)
  `PT_COVER(xc_hello_past_ack, hello_go && rx_valid[XC_VC_ACK])
  `PT_COVER(xc_hello_ahead_ack, hello_seen_q && hello_ahead_q != '0 && ack_pop)
  `PT_COVER(xc_hello_timeout, hello_go && req_cancel_valid_i)
  `PT_ASSERT(xc_gen_kept, awake_q && life_q |=> $stable(gen_q))

endmodule
