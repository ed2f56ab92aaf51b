// =============================================================================
// fv_xc_recv.sv : remote-origin contexts, one request each
// =============================================================================

`include "pt_assert.svh"

module fv_xc_recv
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,

  // REQ channel messages from clusters 1 and 2 to cluster 0
  input logic       msg_offer_i,
  input logic       msg_hello_i,
  input logic       msg_src_i,
  input logic       msg_tracker_i,
  input logic [1:0] msg_seq_i,
  input logic       msg_two_i,
  input logic [1:0] msg_harts_i,

  // HELLO handling, distributor and ACK channel
  input logic       hello_take_i,
  input logic       rmt_ready_i,
  input logic       done_offer_i,
  input logic [1:0] done_pick_i,
  input logic [3:0] done_word_i,
  input logic       ack_ready_i
);
  localparam int unsigned CONTEXTS = 4;
  localparam logic [2:0]  CTX_FREE = 3'd0;

  // ---------------------------------------------------------------------------
  // Reference contexts 2p + t of clusters 1 and 2
  // ---------------------------------------------------------------------------
  logic [CONTEXTS-1:0]      held_q;
  logic [CONTEXTS-1:0]      handed_q;
  logic [CONTEXTS-1:0]      limbo_q;
  logic [CONTEXTS-1:0]      complete_q;
  logic [CONTEXTS-1:0][1:0] seq_q;
  logic [CONTEXTS-1:0][1:0] head_seq_q;
  logic [CONTEXTS-1:0]      was_free_q;
  logic [1:0]               msg_ctx_q;

  // ---------------------------------------------------------------------------
  // Whole messages, each flit held until taken
  // ---------------------------------------------------------------------------
  logic                 rx_valid_q;
  logic [XC_FLIT_W-1:0] rx_flit_q;
  logic                 rx_head_q;
  logic                 rx_tail_q;
  logic [2:0]           left_q;
  logic                 rx_ready;
  logic                 rx_taken;

  assign rx_taken = rx_valid_q && rx_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_flit_q  <= '0;
      rx_head_q  <= 1'b0;
      rx_tail_q  <= 1'b0;
      left_q     <= '0;
    end else if (!rx_valid_q || rx_taken) begin
      if (left_q != '0) begin
        rx_valid_q <= 1'b1;
        rx_flit_q  <= XC_FLIT_W'(left_q);
        rx_head_q  <= 1'b0;
        rx_tail_q  <= left_q == 3'd1;
        left_q     <= left_q - 1'b1;
      end else if (msg_offer_i && msg_hello_i) begin
        pt_xc_hello_t hello;
        hello      = '0;
        hello.msg  = XC_MSG_HELLO;
        hello.src  = msg_src_i ? 3'd2 : 3'd1;
        hello.gen  = XC_GEN_W'(msg_seq_i);
        rx_valid_q <= 1'b1;
        rx_flit_q  <= XC_FLIT_W'(hello);
        rx_head_q  <= 1'b1;
        rx_tail_q  <= 1'b1;
      end else if (msg_offer_i) begin
        pt_xc_req_head_t head;
        head         = '0;
        head.msg     = XC_MSG_REQ;
        head.src     = msg_src_i ? 3'd2 : 3'd1;
        head.tracker = msg_tracker_i;
        head.seq     = SEQ_W'(msg_seq_i);
        head.count   = msg_two_i ? 4'd2 : 4'd1;
        head.origin  = 4'd1;
        head.harts   = HARTS_PER_CL'(msg_harts_i);
        rx_valid_q <= 1'b1;
        rx_flit_q  <= XC_FLIT_W'(head);
        rx_head_q  <= 1'b1;
        rx_tail_q  <= 1'b0;
        left_q     <= msg_two_i ? 3'd4 : 3'd2;
      end else begin
        rx_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic                      hello_wait;
  logic [2:0]                hello_cluster;
  logic                      hello;
  logic                      rmt_valid;
  pt_sd_req_t                rmt;
  logic                      rmt_rd_ready;
  pt_action_t                rmt_rd;
  logic                      done_valid;
  logic [1:0]                done_ctx;
  logic                      done_ready;
  logic                      ack_valid;
  logic [XC_FLIT_W-1:0]      ack_flit;

  assign hello      = hello_take_i && hello_wait;
  assign done_ctx   = done_pick_i;
  assign done_valid = done_offer_i && handed_q[done_ctx];

  pt_xc_recv u_recv (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cluster_id_i    (3'd0),
    .rx_valid_i      (rx_valid_q),
    .rx_ready_o      (rx_ready),
    .rx_flit_i       (rx_flit_q),
    .rx_head_i       (rx_head_q),
    .rx_tail_i       (rx_tail_q),
    .hello_wait_o    (hello_wait),
    .hello_cluster_o (hello_cluster),
    .hello_i         (hello),
    .rmt_valid_o     (rmt_valid),
    .rmt_ready_i     (rmt_ready_i),
    .rmt_o           (rmt),
    .rmt_rd_valid_i  (1'b0),
    .rmt_rd_ready_o  (rmt_rd_ready),
    .rmt_rd_ctx_i    ('0),
    .rmt_rd_index_i  ('0),
    .rmt_rd_o        (rmt_rd),
    .rmt_ack_valid_i (done_valid),
    .rmt_ack_ready_o (done_ready),
    .rmt_ack_ctx_i   (SLOT_W'(done_ctx)),
    .rmt_ack_word_i  ((2 * HARTS_PER_CL)'(done_word_i)),
    .ack_valid_o     (ack_valid),
    .ack_ready_i     (ack_ready_i),
    .ack_flit_o      (ack_flit)
  );

  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // A context is held from the cycle its REQ starts on it until its ACK is
  // queued. The head flit may wait in the unit for a busy context, so the
  // start is seen where the context leaves its free state. A HELLO drops
  // the complete contexts of its cluster not yet handed over or, where one
  // is being offered in that cycle, lets it go on as handed over with its
  // ACK suppressed. Until one or the other is seen, the context is in limbo.
  // ---------------------------------------------------------------------------
  pt_xc_req_head_t     rx_head;
  logic                req_head;
  logic [1:0]          head_ctx;
  logic [CONTEXTS-1:0] started;
  logic                hello_src;
  logic                handoff;
  logic [1:0]          handoff_ctx;

  assign rx_head     = pt_xc_req_head_t'(rx_flit_q);
  assign req_head    = rx_taken && rx_head_q && rx_head.msg == XC_MSG_REQ;
  assign head_ctx    = {rx_head.src == 3'd2, rx_head.tracker};
  assign hello_src   = hello_cluster == 3'd2;
  assign handoff     = rmt_valid && rmt_ready_i;
  assign handoff_ctx = rmt.slot[1:0];

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_start
    assign started[c] = was_free_q[c] && u_recv.state_q[c] != CTX_FREE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      handed_q   <= '0;
      limbo_q    <= '0;
      complete_q <= '0;
      seq_q      <= '0;
      head_seq_q <= '0;
      was_free_q <= '1;
      msg_ctx_q  <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        was_free_q[c] <= u_recv.state_q[c] == CTX_FREE;
        if (started[c]) begin
          held_q[c]     <= 1'b1;
          limbo_q[c]    <= 1'b0;
          complete_q[c] <= 1'b0;
          seq_q[c]      <= head_seq_q[c];
        end
      end
      if (hello) begin
        for (int t = 0; t < 2; t++) begin
          if (!handed_q[{hello_src, 1'(t)}]) begin
            limbo_q[{hello_src, 1'(t)}] <= held_q[{hello_src, 1'(t)}];
          end
        end
      end
      if (req_head) begin
        head_seq_q[head_ctx] <= rx_head.seq[1:0];
        msg_ctx_q            <= head_ctx;
      end
      if (rx_taken && !rx_head_q && rx_tail_q) begin
        complete_q[msg_ctx_q] <= 1'b1;
      end
      if (done_valid && done_ready) begin
        held_q[done_ctx]   <= 1'b0;
        handed_q[done_ctx] <= 1'b0;
        limbo_q[done_ctx]  <= 1'b0;
      end
      if (handoff) begin
        handed_q[handoff_ctx] <= 1'b1;
        limbo_q[handoff_ctx]  <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic one_request;
  logic handed_once;

  always_comb begin
    one_request = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (started[c] && (handed_q[c] || (held_q[c] && !limbo_q[c]))) begin
        one_request = 1'b0;
      end
    end
  end

  assign handed_once = !handoff
                       || (rmt.slot[SLOT_W-1:2] == '0 && held_q[handoff_ctx] && !handed_q[handoff_ctx]
                           && complete_q[handoff_ctx] && rmt.seq == SEQ_W'(seq_q[handoff_ctx]));

`ifdef FORMAL
  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && started_q) begin
      assert (one_request);
      assert (handed_once);
    end
  end
`else
  `PT_ASSERT(recv_one_request, one_request)
  `PT_ASSERT(recv_handed_once, handed_once)
`endif
endmodule
