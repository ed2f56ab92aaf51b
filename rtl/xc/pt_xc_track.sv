// =============================================================================
// pt_xc_track.sv : trackers, ACK matching and peer state
// =============================================================================

`include "pt_assert.svh"

module pt_xc_track
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic       clk_i,
  // The reset also disables the assertions, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  input logic       rst_ni,
  // verilator lint_on SYNCASYNCNET
  input logic [2:0] cluster_id_i,

  // Link generation of this life, valid from a few cycles after reset
  input logic                gen_valid_i,
  input logic [XC_GEN_W-1:0] gen_i,

  // ACK channel from the receive buffer
  input  logic                 rx_valid_i,
  output logic                 rx_ready_o,
  input  logic                 rx_hold_i,
  input  logic [XC_FLIT_W-1:0] rx_flit_i,
  input  logic                 rx_head_i,
  input  logic                 rx_tail_i,

  // Tracker taken by a REQ, and its sequence number a cycle later
  input  logic              alloc_valid_i,
  input  logic [       2:0] alloc_cluster_i,
  input  logic [SLOT_W-1:0] alloc_slot_i,
  output logic              alloc_tracker_o,
  input  logic              alloc_seq_valid_i,
  input  logic [ SEQ_W-1:0] alloc_seq_i,

  // Peer state, and trackers whose REQ must be sent again
  output logic [MAX_CLUSTERS-1:0]             up_o,
  output logic [MAX_CLUSTERS-1:0]             free_o,
  output logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0]             resend_o,
  output logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0][SLOT_W-1:0] tracker_slot_o,

  // Timeout of a request, and HELLO of a cluster
  input  logic              cancel_valid_i,
  input  logic [SLOT_W-1:0] cancel_slot_i,
  input  logic              hello_valid_i,
  input  logic [       2:0] hello_cluster_i,
  output logic              busy_o,

  // Matched ACKs to pt_sd_dist
  output logic                      res_valid_o,
  input  logic                      res_ready_i,
  output logic [        SLOT_W-1:0] res_slot_o,
  output logic [         SEQ_W-1:0] res_seq_o,
  output logic [               2:0] res_cluster_o,
  output logic [2*HARTS_PER_CL-1:0] res_word_o,

  // Dropped ACKs
  output logic    err_valid_o,
  input  logic    err_ready_i,
  output pt_err_t err_o,
  output logic    late_ack_o
);

  localparam int unsigned ERR_DEPTH = 2;
  localparam int unsigned ERR_CNT_W = $clog2(ERR_DEPTH + 1);

  // Reasons in the error log detail
  typedef enum logic [1:0] {
    DROP_NOT_UP     = 2'd0,
    DROP_NO_TRACKER = 2'd1,
    DROP_SEQ        = 2'd2,
    DROP_TIMED_OUT  = 2'd3
  } drop_e;

  // Trackers
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0]             held_q;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0]             named_q;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0]             stale_q;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0]             resend_q;
  logic [XC_TRACKERS-1:0]                               reuse;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0][SLOT_W-1:0] slot_q;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0][SEQ_W-1:0]  seq_q;
  logic [MAX_CLUSTERS-1:0]                              up_q;
  logic                                                 named_valid_q;
  logic [2:0]                                           named_cluster_q;
  logic                                                 named_tracker_q;

  // Incoming ACK
  pt_xc_head_t head;
  pt_xc_ack_t  ack;
  pt_xc_hello_t hello_ack;
  logic        pop;
  logic        well_formed;
  logic        is_ack;
  logic        is_hello_ack;
  logic        take_up;
  logic        held;
  logic        seq_match;
  logic        timing_out;
  logic        matched;
  logic        freed;
  logic        dropped;
  drop_e       reason;

  // Causes that free a tracker
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0] free_by_ack;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0] free_by_cancel;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0] free_by_hello;
  logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0] cancel_hit;

  // Matched ACK waiting for pt_sd_dist
  logic                      res_valid_q;
  logic [SLOT_W-1:0]         res_slot_q;
  logic [SEQ_W-1:0]          res_seq_q;
  logic [2:0]                res_cluster_q;
  logic                      res_tracker_q;
  logic [2*HARTS_PER_CL-1:0] res_word_q;
  logic                      res_cancelled;

  // Error log
  logic                 err_push;
  logic                 err_push_ready;
  pt_err_t              err_entry;
  logic [ERR_CNT_W-1:0] err_count;
  logic                 late_ack_q;

  // ===========================================================================
  // ACK channel
  // ===========================================================================
  // An ACK is taken when the answer register is free, and only with the log
  // empty, so a later timeout of the held answer still finds a log place.
  // A HELLO that has waited for the flits ahead of it holds the channel.
  assign head      = pt_xc_head_t'(rx_flit_i);
  assign ack       = pt_xc_ack_t'(rx_flit_i);
  assign hello_ack = pt_xc_hello_t'(rx_flit_i);

  assign pop        = rx_valid_i && !rx_hold_i && (!res_valid_q || res_ready_i) &&
                      err_count == '0;
  assign rx_ready_o = pop;

  assign well_formed  = rx_head_i && rx_tail_i && head.dst == cluster_id_i &&
                        head.src != cluster_id_i;
  assign is_ack       = well_formed && head.msg == XC_MSG_ACK;
  assign is_hello_ack = well_formed && head.msg == XC_MSG_HELLO_ACK;

  // A HELLO_ACK of an earlier life answers a HELLO that this life never
  // sent. So does one that arrives before the generation has stepped, while
  // gen_i still holds the number of the life before.
  assign take_up      = pop && is_hello_ack && gen_valid_i && hello_ack.gen == gen_i;

  assign held      = held_q[ack.src][ack.tracker];
  assign seq_match = named_q[ack.src][ack.tracker] && seq_q[ack.src][ack.tracker] == ack.seq;
  // An ACK that meets the timeout of its request in the same cycle is late
  assign timing_out = cancel_valid_i && slot_q[ack.src][ack.tracker] == cancel_slot_i;
  assign matched   = pop && is_ack && up_q[ack.src] && held && seq_match &&
                     !stale_q[ack.src][ack.tracker] && !timing_out;
  // Any ACK on the tracker of a timed-out request frees it, because the
  // request's own ACK may never come when its REQ met a context in use.
  assign freed     = pop && is_ack && up_q[ack.src] && held &&
                     (seq_match || stale_q[ack.src][ack.tracker]);
  assign dropped   = pop && is_ack && !matched;

  always_comb begin
    if (!up_q[ack.src]) begin
      reason = DROP_NOT_UP;
    end else if (!held) begin
      reason = DROP_NO_TRACKER;
    end else if (stale_q[ack.src][ack.tracker] || timing_out) begin
      reason = DROP_TIMED_OUT;
    end else begin
      reason = DROP_SEQ;
    end
  end

  // ===========================================================================
  // Trackers
  // ===========================================================================
  // A REQ sent again takes the tracker it had, any other REQ the lowest free
  always_comb begin
    for (int unsigned cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      free_o[cluster] = held_q[cluster] != '1;
    end
    for (int unsigned tracker = 0; tracker < XC_TRACKERS; tracker++) begin
      reuse[tracker] = resend_q[alloc_cluster_i][tracker] &&
                       slot_q[alloc_cluster_i][tracker] == alloc_slot_i;
    end
    alloc_tracker_o = reuse != '0 ? !reuse[0] : held_q[alloc_cluster_i][0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q          <= '0;
      named_q         <= '0;
      stale_q         <= '0;
      resend_q        <= '0;
      slot_q          <= '0;
      up_q            <= '0;
      named_valid_q   <= 1'b0;
      named_cluster_q <= '0;
      named_tracker_q <= 1'b0;
    end else begin
      named_valid_q   <= alloc_valid_i;
      named_cluster_q <= alloc_cluster_i;
      named_tracker_q <= alloc_tracker_o;

      // A REQ sent again keeps its sequence number, so the tracker stays
      // named and the ACK of the first copy is still taken in the cycle after.
      if (alloc_valid_i) begin
        held_q[alloc_cluster_i][alloc_tracker_o]   <= 1'b1;
        named_q[alloc_cluster_i][alloc_tracker_o]  <= reuse != '0;
        stale_q[alloc_cluster_i][alloc_tracker_o]  <= 1'b0;
        resend_q[alloc_cluster_i][alloc_tracker_o] <= 1'b0;
        slot_q[alloc_cluster_i][alloc_tracker_o]  <= alloc_slot_i;
      end
      if (named_valid_q && alloc_seq_valid_i) begin
        named_q[named_cluster_q][named_tracker_q] <= 1'b1;
      end

      // A tracker of a timed-out request stays held for its late ACK. One
      // whose REQ still waits to be sent again is freed at once, because no
      // copy of that REQ is left to be answered with a sequence number
      // other than the one the destination already holds.
      for (int unsigned cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
        for (int unsigned tracker = 0; tracker < XC_TRACKERS; tracker++) begin
          if (cancel_hit[cluster][tracker]) begin
            stale_q[cluster][tracker]  <= !resend_q[cluster][tracker];
            resend_q[cluster][tracker] <= 1'b0;
          end
          if (free_by_ack[cluster][tracker] || free_by_cancel[cluster][tracker] ||
              free_by_hello[cluster][tracker]) begin
            held_q[cluster][tracker] <= 1'b0;
          end
        end
      end

      if (freed) begin
        resend_q[ack.src][ack.tracker] <= 1'b0;
      end
      if (take_up) begin
        up_q[head.src] <= 1'b1;
      end
      // After HELLO a tracker keeps its request, whose REQ is sent again
      if (hello_valid_i) begin
        for (int unsigned tracker = 0; tracker < XC_TRACKERS; tracker++) begin
          if (held_q[hello_cluster_i][tracker] && !stale_q[hello_cluster_i][tracker] &&
              !cancel_hit[hello_cluster_i][tracker]) begin
            resend_q[hello_cluster_i][tracker] <= 1'b1;
          end
        end
      end
    end
  end

  // A timeout in the cycle of a HELLO goes first, so the HELLO frees the
  // tracker as one of a timed-out request.
  always_comb begin
    for (int unsigned cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      for (int unsigned tracker = 0; tracker < XC_TRACKERS; tracker++) begin
        cancel_hit[cluster][tracker]     = cancel_valid_i && held_q[cluster][tracker] &&
                                           slot_q[cluster][tracker] == cancel_slot_i;
        free_by_ack[cluster][tracker]    = freed && ack.src == 3'(cluster) &&
                                           ack.tracker == 1'(tracker);
        free_by_cancel[cluster][tracker] = cancel_hit[cluster][tracker] &&
                                           resend_q[cluster][tracker];
        free_by_hello[cluster][tracker]  = hello_valid_i && hello_cluster_i == 3'(cluster) &&
                                           held_q[cluster][tracker] &&
                                           (stale_q[cluster][tracker] ||
                                            cancel_hit[cluster][tracker]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (named_valid_q && alloc_seq_valid_i) begin
      seq_q[named_cluster_q][named_tracker_q] <= alloc_seq_i;
    end
  end

  assign up_o           = up_q;
  assign resend_o       = resend_q;
  assign tracker_slot_o = slot_q;

  // ===========================================================================
  // Answer to pt_sd_dist
  // ===========================================================================
  // A timeout of the held answer's request turns it into a late ACK. The
  // distributor never takes an answer in the cycle of a timeout.
  assign res_cancelled = res_valid_q && !res_ready_i && cancel_valid_i &&
                         cancel_slot_i == res_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else if (matched) begin
      res_valid_q <= 1'b1;
    end else if (res_ready_i || res_cancelled) begin
      res_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (matched) begin
      res_slot_q    <= slot_q[ack.src][ack.tracker];
      res_seq_q     <= ack.seq;
      res_cluster_q <= ack.src;
      res_tracker_q <= ack.tracker;
      res_word_q    <= ack.status;
    end
  end

  assign res_valid_o   = res_valid_q;
  assign res_slot_o    = res_slot_q;
  assign res_seq_o     = res_seq_q;
  assign res_cluster_o = res_cluster_q;
  assign res_word_o    = res_word_q;
  assign busy_o        = res_valid_q;

  // ===========================================================================
  // Error log
  // ===========================================================================
  assign err_push = dropped || res_cancelled;

  always_comb begin
    err_entry      = '0;
    err_entry.kind = ERR_XC_LATE_ACK;
    if (res_cancelled) begin
      err_entry.info = 56'({DROP_TIMED_OUT, res_cluster_q, res_tracker_q, res_seq_q});
    end else begin
      err_entry.info = 56'({reason, ack.src, ack.tracker, ack.seq});
    end
  end

  pt_fifo #(
    .DEPTH (ERR_DEPTH),
    .T     (pt_err_t)
  ) u_err_queue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (1'b0),
    .push_valid_i (err_push),
    .push_ready_o (err_push_ready),
    .push_i       (err_entry),
    .pop_valid_o  (err_valid_o),
    .pop_ready_i  (err_ready_i),
    .pop_o        (err_o),
    .count_o      (err_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_ack_q <= 1'b0;
    end else begin
      late_ack_q <= err_push;
    end
  end

  assign late_ack_o = late_ack_q;

  // Fields read through the other view of the flit
  logic unused_fields;
  assign unused_fields = ^{head.body, ack.rsvd, ack.dst, ack.msg, hello_ack.rsvd, hello_ack.pad,
                           hello_ack.dst, hello_ack.src, hello_ack.msg};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(track_valid_known, {rx_ready_o, res_valid_o, err_valid_o, late_ack_o})
  // An answer whose request times out while it waits is withdrawn
  `PT_ASSERT(track_res_stable, res_valid_o && !res_ready_i && !res_cancelled |=>
                               res_valid_o && $stable({res_slot_o, res_seq_o, res_cluster_o,
                                                       res_word_o}))
  `PT_ASSERT(track_resend_seq, named_valid_q && named_q[named_cluster_q][named_tracker_q] |->
                               seq_q[named_cluster_q][named_tracker_q] == alloc_seq_i)
  `PT_ASSERT(track_err_room, err_push |-> err_push_ready)
  `PT_ASSERT(track_one_drop, !(dropped && res_cancelled))
  `PT_ASSERT(track_alloc_free, alloc_valid_i |-> (free_o[alloc_cluster_i] || reuse != '0) &&
                               up_q[alloc_cluster_i])
  `PT_ASSERT(track_resend_held, (resend_q & ~held_q) == '0 && (resend_q & stale_q) == '0)
  `PT_ASSERT_ONEHOT0(track_reuse_one, reuse)
  `PT_ASSERT(track_alloc_alone, alloc_valid_i |-> !hello_valid_i &&
                                !(cancel_valid_i && cancel_slot_i == alloc_slot_i))
  `PT_ASSERT(track_alloc_spaced, alloc_valid_i |=> !alloc_valid_i)
  `PT_ASSERT(track_hello_alone, hello_valid_i |-> !res_valid_q && !pop)
  `PT_ASSERT(track_hold, rx_hold_i |-> !pop)
  `PT_ASSERT(track_named_next, named_valid_q |-> alloc_seq_valid_i)
  `PT_ASSERT(track_own_idle, held_q[cluster_id_i] == '0 && !up_q[cluster_id_i])

  // A tracker is freed only by its own ACK, a timeout or a HELLO
  for (genvar cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin : g_free_cause
    for (genvar tracker = 0; tracker < XC_TRACKERS; tracker++) begin : g_tracker
      `PT_ASSERT(track_free_cause, $fell(held_q[cluster][tracker]) |->
                                   $past(free_by_ack[cluster][tracker] ||
                                         free_by_cancel[cluster][tracker] ||
                                         free_by_hello[cluster][tracker]))
    end
    `PT_ASSERT(track_up_current, $rose(up_q[cluster]) |->
                                 $past(pop && is_hello_ack && head.src == 3'(cluster) &&
                                       gen_valid_i && hello_ack.gen == gen_i))
  end
  `PT_ASSERT(track_ack_frees, free_by_ack != '0 |->
                              (matched || stale_q[ack.src][ack.tracker] || timing_out))

  `PT_COVER(track_matched, matched)
  `PT_COVER(track_cancel_resend, free_by_cancel != '0)
  `PT_COVER(track_old_gen, pop && is_hello_ack && !take_up)
  `PT_COVER(track_late_timed_out, freed && !matched)
  `PT_COVER(track_seq_differs, dropped && reason == DROP_SEQ)
  `PT_COVER(track_not_up, dropped && reason == DROP_NOT_UP)
  `PT_COVER(track_res_cancelled, res_cancelled)
  `PT_COVER(track_both_held, held_q[0] == '1 || held_q[1] == '1)
  `PT_COVER(track_resend, alloc_valid_i && reuse != '0)
  `PT_COVER(track_hello_cancel, hello_valid_i && cancel_hit[hello_cluster_i] != '0)

endmodule
