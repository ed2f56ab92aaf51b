// =============================================================================
// fv_xc_track.sv : link tracker release and HELLO_ACK generation
// =============================================================================

`include "pt_assert.svh"

module fv_xc_track
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic [XC_GEN_W-1:0] gen_i,
  input logic                gen_step_i,

  // ACK channel flit choices, peers 1 and 2 of cluster 0
  input logic                rx_offer_i,
  input logic [1:0]          rx_kind_i,
  input logic [1:0]          rx_src_i,
  input logic                rx_dst_i,
  input logic                rx_tracker_i,
  input logic [1:0]          rx_seq_i,
  input logic [XC_GEN_W-1:0] rx_gen_i,
  input logic                rx_head_i,
  input logic                rx_tail_i,

  // REQs taken, timeouts and HELLOs
  input logic                alloc_offer_i,
  input logic                alloc_peer_i,
  input logic                alloc_slot_i,
  input logic                cancel_valid_i,
  input logic                cancel_slot_i,
  input logic                hello_offer_i,
  input logic                hello_peer_i,
  input logic                rx_hold_i,
  input logic                res_ready_i,
  input logic                err_ready_i
);
  localparam int unsigned PEERS = 2;

  // Reference trackers of clusters 1 and 2
  logic [PEERS-1:0][XC_TRACKERS-1:0]      named_q;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      slot_q;
  logic [PEERS-1:0][XC_TRACKERS-1:0][1:0] model_seq_q;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      stale_q;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      again_q;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      cancel_here;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      may_free;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      must_free;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      may_free_q;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      must_free_q;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      unit_held;
  logic [PEERS-1:0][XC_TRACKERS-1:0]      unit_held_q;
  logic [PEERS-1:0]                       may_up;
  logic [PEERS-1:0]                       may_up_q;
  logic [PEERS-1:0]                       up_q;
  logic                                   last_peer_q;
  logic                                   last_tracker_q;

  // ---------------------------------------------------------------------------
  // An ACK-channel flit is held until taken, a REQ goes only on a free
  // tracker of a cluster that is up with its number a cycle later and never
  // right after another REQ, and a HELLO is handled only with the ACK buffer
  // empty and no REQ taken
  // ---------------------------------------------------------------------------
  logic                 rx_valid_q;
  logic                 gen_valid_q;
  logic                 rx_valid;
  logic [XC_FLIT_W-1:0] rx_flit_q;
  logic                 rx_head_q;
  logic                 rx_tail_q;
  logic                 rx_ready;
  logic                 rx_taken;
  logic [MAX_CLUSTERS-1:0] up;
  logic [MAX_CLUSTERS-1:0] free;
  logic                 busy;
  logic [2:0]           alloc_cluster;
  logic                 alloc_valid;
  logic                 alloc_tracker;
  logic                 seq_valid_q;
  logic [1:0]           seq_q;
  logic                 resend_take;
  logic                 slot_busy;
  logic                 res_valid;
  logic [SLOT_W-1:0]    res_slot;
  logic                 cancel_valid;

  assign cancel_valid = cancel_valid_i;
  logic [1:0][1:0]      slot_seq_q;
  logic                 alloc_slot;
  logic [1:0]           alloc_seq;
  logic [2:0]           hello_cluster;
  logic                 hello_valid;

  pt_xc_ack_t   offer_ack;
  pt_xc_hello_t offer_hello_ack;

  always_comb begin
    offer_ack             = '0;
    offer_ack.msg         = XC_MSG_ACK;
    offer_ack.src         = 3'(rx_src_i);
    offer_ack.dst         = 3'(rx_dst_i);
    offer_ack.tracker     = rx_tracker_i;
    offer_ack.seq         = SEQ_W'(rx_seq_i);
    offer_hello_ack       = '0;
    offer_hello_ack.msg   = XC_MSG_HELLO_ACK;
    offer_hello_ack.src   = 3'(rx_src_i);
    offer_hello_ack.dst   = 3'(rx_dst_i);
    offer_hello_ack.gen   = rx_gen_i;
  end

  assign rx_valid      = rx_valid_q;
  assign rx_taken      = rx_valid && rx_ready;

  // The generation becomes valid some cycles after reset and stays valid

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q <= 1'b0;
    end else if (gen_step_i) begin
      gen_valid_q <= 1'b1;
    end
  end
  assign alloc_cluster = alloc_peer_i ? 3'd2 : 3'd1;
  assign alloc_valid   = alloc_offer_i && free[alloc_cluster] && up[alloc_cluster]
                         && !cancel_valid && !slot_busy && !seq_valid_q
                         && (!resend_take || again_q[alloc_peer_i][alloc_tracker]);

  // A slot has one REQ per cluster, sent again only after HELLO
  always_comb begin
    slot_busy = 1'b0;
    for (int t = 0; t < XC_TRACKERS; t++) begin
      if (unit_held[alloc_peer_i][t] && slot_q[alloc_peer_i][t] == alloc_slot_i
          && !again_q[alloc_peer_i][t]) begin
        slot_busy = 1'b1;
      end
    end
  end
  assign hello_cluster = hello_peer_i ? 3'd2 : 3'd1;
  // A HELLO is handled only while it holds the ACK channel, and a timeout
  // may come in its cycle
  assign hello_valid   = hello_offer_i && rx_hold_i && !busy && !res_valid && !alloc_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q  <= 1'b0;
      rx_flit_q   <= '0;
      rx_head_q   <= 1'b0;
      rx_tail_q   <= 1'b0;
      seq_valid_q <= 1'b0;
      seq_q       <= '0;
    end else begin
      if (!rx_valid_q || rx_taken) begin
        rx_valid_q <= rx_offer_i;
        rx_flit_q  <= rx_kind_i == 2'd1 ? XC_FLIT_W'(offer_hello_ack)
                      : rx_kind_i == 2'd3 ? {rx_flit_q[XC_FLIT_W-1:4], XC_MSG_REQ}
                      : XC_FLIT_W'(offer_ack);
        rx_head_q  <= rx_head_i;
        rx_tail_q  <= rx_tail_i;
      end
      seq_valid_q <= alloc_valid;
      seq_q       <= alloc_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0]             resend;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0][SLOT_W-1:0] tracker_slot;
  logic [SEQ_W-1:0]          res_seq;
  logic [2:0]                res_cluster;
  logic [2*HARTS_PER_CL-1:0] res_word;
  logic                      err_valid;
  pt_err_t                   err;
  logic                      late_ack;

  pt_xc_track u_track (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cluster_id_i      (3'd0),
    .gen_i             (gen_i),
    .gen_valid_i       (gen_valid_q),
    .rx_valid_i        (rx_valid),
    .rx_ready_o        (rx_ready),
    .rx_hold_i         (rx_hold_i),
    .rx_flit_i         (rx_flit_q),
    .rx_head_i         (rx_head_q),
    .rx_tail_i         (rx_tail_q),
    .alloc_valid_i     (alloc_valid),
    .alloc_cluster_i   (alloc_cluster),
    .alloc_slot_i      (SLOT_W'(alloc_slot)),
    .alloc_tracker_o   (alloc_tracker),
    .alloc_seq_valid_i (seq_valid_q),
    .alloc_seq_i       (SEQ_W'(seq_q)),
    .up_o              (up),
    .free_o            (free),
    .resend_o          (resend),
    .tracker_slot_o    (tracker_slot),
    .cancel_valid_i    (cancel_valid),
    .cancel_slot_i     (SLOT_W'(cancel_slot_i)),
    .hello_valid_i     (hello_valid),
    .hello_cluster_i   (hello_cluster),
    .busy_o            (busy),
    .res_valid_o       (res_valid),
    .res_ready_i       (res_ready_i),
    .res_slot_o        (res_slot),
    .res_seq_o         (res_seq),
    .res_cluster_o     (res_cluster),
    .res_word_o        (res_word),
    .err_valid_o       (err_valid),
    .err_ready_i       (err_ready_i),
    .err_o             (err),
    .late_ack_o        (late_ack)
  );

  // ---------------------------------------------------------------------------
  // Reference trackers
  // ---------------------------------------------------------------------------

  pt_xc_ack_t   rx_ack;
  pt_xc_hello_t rx_hello_ack;
  logic         one_flit;

  assign rx_ack       = pt_xc_ack_t'(rx_flit_q);
  assign rx_hello_ack = pt_xc_hello_t'(rx_flit_q);
  assign one_flit     = rx_head_q && rx_tail_q && rx_ack.dst == 3'd0;

  for (genvar p = 0; p < PEERS; p++) begin : g_peer
    for (genvar t = 0; t < XC_TRACKERS; t++) begin : g_tracker
      assign unit_held[p][t] = u_track.held_q[p+1][t];
    end
  end

  // A REQ sent again after HELLO reuses its tracker. Each slot's request
  // keeps its number until it is answered or times out.
  assign resend_take = unit_held[alloc_peer_i][alloc_tracker];
  assign alloc_slot  = alloc_slot_i;
  assign alloc_seq   = slot_seq_q[alloc_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_seq_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        logic slot_live;
        slot_live = 1'b0;
        for (int p = 0; p < PEERS; p++) begin
          for (int t = 0; t < XC_TRACKERS; t++) begin
            if (unit_held[p][t] && slot_q[p][t] == 1'(s)) begin
              slot_live = 1'b1;
            end
          end
        end
        // A slot takes a new request once its last ACK is in or it times out
        if ((cancel_valid && cancel_slot_i == 1'(s))
            || (res_valid && res_ready_i && res_slot == SLOT_W'(s) && !slot_live
                && !(alloc_valid && alloc_slot_i == 1'(s)))) begin
          slot_seq_q[s] <= slot_seq_q[s] + 1'b1;
        end
      end
    end
  end

  // Legal reasons to free a tracker in this cycle, and the one that must. A
  // tracker's number is known from the cycle after its REQ is taken.
  always_comb begin
    for (int p = 0; p < PEERS; p++) begin
      logic ack_here;
      logic hello_here;
      hello_here = hello_valid && hello_cluster == 3'(p + 1);
      for (int t = 0; t < XC_TRACKERS; t++) begin
        logic own_ack;
        cancel_here[p][t] = cancel_valid && cancel_slot_i == slot_q[p][t];
        ack_here = rx_taken && one_flit && rx_ack.msg == XC_MSG_ACK && rx_ack.src == 3'(p + 1)
                   && rx_ack.tracker == 1'(t);
        own_ack  = named_q[p][t] && rx_ack.seq == SEQ_W'(model_seq_q[p][t]);
        may_free[p][t]  = unit_held[p][t]
                          && ((ack_here && up_q[p] && (stale_q[p][t] || own_ack))
                              || (cancel_here[p][t] && again_q[p][t])
                              || (hello_here && (stale_q[p][t] || cancel_here[p][t])));
        // A timeout frees a REQ waiting to be sent again, and a HELLO frees a
        // timed-out tracker, also one timing out in its cycle
        must_free[p][t] = unit_held[p][t]
                          && ((ack_here && up_q[p] && !stale_q[p][t] && own_ack)
                              || (cancel_here[p][t] && again_q[p][t])
                              || (hello_here && (stale_q[p][t] || cancel_here[p][t])));
      end
      may_up[p] = rx_taken && one_flit && rx_hello_ack.msg == XC_MSG_HELLO_ACK
                  && rx_hello_ack.src == 3'(p + 1) && rx_hello_ack.gen == gen_i && gen_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      named_q        <= '0;
      slot_q         <= '0;
      model_seq_q    <= '0;
      stale_q        <= '0;
      again_q        <= '0;
      may_free_q     <= '0;
      must_free_q    <= '0;
      unit_held_q    <= '0;
      may_up_q       <= '0;
      up_q           <= '0;
      last_peer_q    <= 1'b0;
      last_tracker_q <= 1'b0;
    end else begin
      may_free_q  <= may_free;
      must_free_q <= must_free;
      unit_held_q <= unit_held;
      may_up_q    <= may_up;
      up_q        <= {up[2], up[1]};

      for (int p = 0; p < PEERS; p++) begin
        for (int t = 0; t < XC_TRACKERS; t++) begin
          if (cancel_here[p][t] && unit_held[p][t]) begin
            stale_q[p][t] <= 1'b1;
          end
          if (hello_valid && hello_cluster == 3'(p + 1) && unit_held[p][t] && !stale_q[p][t]
              && !cancel_here[p][t]) begin
            again_q[p][t] <= 1'b1;
          end
        end
      end

      if (alloc_valid && resend_take) begin
        again_q[alloc_peer_i][alloc_tracker] <= 1'b0;
      end else if (alloc_valid) begin
        named_q[alloc_peer_i][alloc_tracker] <= 1'b0;
        slot_q[alloc_peer_i][alloc_tracker]  <= alloc_slot_i;
        stale_q[alloc_peer_i][alloc_tracker] <= 1'b0;
        again_q[alloc_peer_i][alloc_tracker] <= 1'b0;
      end
      if (alloc_valid) begin
        last_peer_q    <= alloc_peer_i;
        last_tracker_q <= alloc_tracker;
      end
      if (seq_valid_q) begin
        named_q[last_peer_q][last_tracker_q]     <= 1'b1;
        model_seq_q[last_peer_q][last_tracker_q] <= seq_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic freed_legally;
  logic freed_by_own_ack;
  logic up_by_current_gen;
  logic alloc_free_tracker;

  always_comb begin
    freed_legally    = 1'b1;
    freed_by_own_ack = 1'b1;
    for (int p = 0; p < PEERS; p++) begin
      for (int t = 0; t < XC_TRACKERS; t++) begin
        if (unit_held_q[p][t] && !unit_held[p][t] && !may_free_q[p][t]) begin
          freed_legally = 1'b0;
        end
        if (must_free_q[p][t] && unit_held[p][t]) begin
          freed_by_own_ack = 1'b0;
        end
      end
    end

    up_by_current_gen = 1'b1;
    for (int p = 0; p < PEERS; p++) begin
      if (!up_q[p] && up[p+1] && !may_up_q[p]) begin
        up_by_current_gen = 1'b0;
      end
    end

    alloc_free_tracker = !alloc_valid || !resend_take || resend[alloc_cluster][alloc_tracker];
  end

`ifdef FORMAL
  // Reset in the first cycle, and one generation for the life
  logic started_q = 1'b0;
  logic [XC_GEN_W-1:0] gen_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    gen_q     <= gen_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (started_q) begin
      assume (gen_i == gen_q);
    end
    if (rst_ni && started_q) begin
      assert (freed_legally);
      assert (freed_by_own_ack);
      assert (up_by_current_gen);
      assert (alloc_free_tracker);
    end
  end
`else
  `PT_ASSERT(track_freed_legally, freed_legally)
  `PT_ASSERT(track_freed_by_own_ack, freed_by_own_ack)
  `PT_ASSERT(track_up_by_current_gen, up_by_current_gen)
  `PT_ASSERT(track_alloc_free_tracker, alloc_free_tracker)

  // A tracker stays held until an event that may free it
  for (genvar p = 0; p < PEERS; p++) begin : g_held
    for (genvar t = 0; t < XC_TRACKERS; t++) begin : g_tracker
      track_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
        unit_held[p][t] && !may_free[p][t] |=> unit_held[p][t])
        else $error("[%m] tracker %0d of peer %0d freed without its ACK, timeout or HELLO", t, p);
    end
  end
`endif
endmodule
