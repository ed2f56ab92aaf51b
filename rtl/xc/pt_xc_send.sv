// =============================================================================
// pt_xc_send.sv : REQ and HELLO messages toward other clusters
// =============================================================================

`include "pt_assert.svh"

module pt_xc_send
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

  // Clusters that answered HELLO, free trackers and REQs to send again
  input logic [MAX_CLUSTERS-1:0]                               up_i,
  input logic [MAX_CLUSTERS-1:0]                               free_i,
  input logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0]              resend_i,
  input logic [MAX_CLUSTERS-1:0][XC_TRACKERS-1:0][SLOT_W-1:0]  tracker_slot_i,

  // HELLO again to a cluster whose HELLO_ACK is still awaited
  input logic       again_valid_i,
  input logic [2:0] again_cluster_i,

  // Tracker taken with the REQ
  output logic              alloc_valid_o,
  output logic [       2:0] alloc_cluster_o,
  output logic [SLOT_W-1:0] alloc_slot_o,
  input  logic              alloc_tracker_i,
  output logic              alloc_seq_valid_o,
  output logic [ SEQ_W-1:0] alloc_seq_o,

  // A matched ACK waits for pt_sd_dist, which may clear a REQ bit
  input  logic                                      answer_wait_i,

  // Requests waiting for a REQ, from pt_sd_dist
  input  logic [       SLOTS-1:0][MAX_CLUSTERS-1:0] pend_i,
  output logic                                      take_valid_o,
  input  logic                                      take_ready_i,
  output logic [      SLOT_W-1:0]                   take_slot_o,
  output logic [             2:0]                   take_cluster_o,
  input  logic [       SEQ_W-1:0]                   seq_i,
  input  logic [             3:0]                   origin_i,
  input  logic [      ACT_IX_W:0]                   count_i,
  input  logic [HARTS_PER_CL-1:0]                   harts_i,
  output logic                                      hold_valid_o,
  output logic [      SLOT_W-1:0]                   hold_slot_o,

  // Payload RAM reads
  output logic                      act_rd_valid_o,
  input  logic                      act_rd_grant_i,
  output logic       [  SLOT_W-1:0] act_rd_slot_o,
  output logic       [ACT_IX_W-1:0] act_rd_index_o,
  input  pt_action_t                act_rd_i,

  // Flits of the REQ channel
  output logic                 flit_valid_o,
  input  logic                 flit_ready_i,
  output logic [XC_FLIT_W-1:0] flit_o,
  output logic                 flit_head_o,
  output logic                 flit_tail_o
);

  localparam int unsigned CLUSTER_W = $clog2(MAX_CLUSTERS);
  localparam int unsigned COUNT_W   = ACT_IX_W + 1;
  localparam int unsigned ACT_DEPTH = 2;

  typedef struct packed {
    logic [2*XC_FLIT_W-1:0] raw;
    logic                   last;
  } act_entry_t;

  // Payload format of a decoded action, as it travels in a REQ
  function automatic logic [2*XC_FLIT_W-1:0] encode(input pt_action_t action);
    pt_sd_raw_action_t raw;
    raw          = '0;
    raw.kind     = action.kind;
    raw.scope_vs = action.scope_vs;
    raw.use_asid = action.use_asid;
    raw.every    = action.every;
    raw.pages    = action.pages;
    raw.asid     = action.asid;
    raw.vmid     = 14'(action.vmid);
    raw.addr     = {action.vpn, 12'h000};
    return raw;
  endfunction

  // Pick
  logic [MAX_CLUSTERS-1:0] own;
  logic [MAX_CLUSTERS-1:0] waiting;
  logic [MAX_CLUSTERS-1:0] candidates;
  logic [MAX_CLUSTERS-1:0] resend_any;
  logic [MAX_CLUSTERS-1:0] resends;
  logic                    resend_pick;
  logic [SLOTS-1:0]        resend_column;
  logic [MAX_CLUSTERS-1:0][SLOTS-1:0] resend_mask;
  logic [MAX_CLUSTERS-1:0][SLOTS-1:0] resend_mask_q;
  logic                    pick_resend;

  // Age order of the slots, by the cycle their first REQ bit rose
  logic [SLOTS-1:0]            row_any;
  logic [SLOTS-1:0]            row_any_q;
  logic [SLOTS-1:0]            rise;
  logic [SLOTS-1:0]            resend_slot;
  logic [SLOTS-1:0]            rise_new;
  logic [SLOTS-1:0][SLOTS-1:0] older_q;
  logic [SLOTS-1:0][MAX_CLUSTERS-1:0] aged;
  logic [SLOTS-1:0][MAX_CLUSTERS-1:0] pend_q;
  logic [SLOTS-1:0]            oldest;
  logic [MAX_CLUSTERS-1:0] cluster_grant;
  logic [CLUSTER_W-1:0]    cluster_pick;
  logic [SLOTS-1:0]        column;
  logic [SLOT_W-1:0]       slot_pick;
  logic                    pick_load;
  logic                    chosen_q;
  logic [MAX_CLUSTERS-1:0] chosen_grant_q;
  logic [CLUSTER_W-1:0]    chosen_cluster_q;
  logic                    chosen_resend_q;
  logic                    slot_load;
  logic                    pick_valid_q;
  logic [SLOT_W-1:0]       pick_slot_q;
  logic [CLUSTER_W-1:0]    pick_cluster_q;
  logic                    pick_live;
  logic                    take;

  // HELLO
  logic [MAX_CLUSTERS-1:0] hello_pend_q;
  logic [MAX_CLUSTERS-1:0] hello_left;
  logic [CLUSTER_W-1:0]    hello_cluster;
  logic                    hello_load;

  // Message in progress
  logic                 busy_q;
  logic                 info_q;
  logic [SLOT_W-1:0]    slot_q;
  logic [CLUSTER_W-1:0] cluster_q;
  logic                 tracker_q;
  logic [COUNT_W-1:0]   count_q;
  logic [COUNT_W-1:0]   count;
  logic [COUNT_W-1:0]   read_index_q;
  logic                 reads_left;
  logic                 read_in_flight_q;
  logic                 read;
  logic                 head_valid_q;
  logic [XC_FLIT_W-1:0] head_flit_q;
  logic                 head_tail_q;
  pt_xc_req_head_t      req_head;
  pt_xc_hello_t         hello_head;

  // Actions on their way to the link
  logic                            act_push;
  act_entry_t                      act_push_entry;
  logic                            act_push_ready;
  logic                            act_valid;
  logic                            act_pop;
  act_entry_t                      act_entry;
  logic [$clog2(ACT_DEPTH+1)-1:0]  act_count;
  logic                            half_q;
  logic                            send;
  logic                            tail_sent;

  // ===========================================================================
  // Pick
  // ===========================================================================
  // A REQ goes only to a cluster that answered HELLO and has a free tracker.
  // Clusters take turns, and each sends its oldest waiting request first. A
  // REQ sent again after the destination's HELLO goes first, on its own
  // tracker. The destination is chosen in one cycle and its oldest slot in
  // the next, so the round-robin and the age matrix are on separate paths.
  always_comb begin
    own = '0;
    own[cluster_id_i] = 1'b1;
    for (int unsigned cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      waiting[cluster] = 1'b0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        waiting[cluster] |= aged[slot][cluster];
      end
    end
  end

  // Slots to send again, one mask per cluster. The mask is registered so that
  // the trackers' slot numbers stay off the pick path. It lags the trackers
  // by a cycle, which the check at the offer covers.
  always_comb begin
    resend_mask = '0;
    for (int unsigned cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      for (int unsigned tracker = 0; tracker < XC_TRACKERS; tracker++) begin
        if (resend_i[cluster][tracker]) begin
          resend_mask[cluster][tracker_slot_i[cluster][tracker]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_mask_q <= '0;
    end else begin
      resend_mask_q <= resend_mask;
    end
  end

  always_comb begin
    for (int unsigned cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      resend_any[cluster] = resend_i[cluster] != '0;
      resends[cluster]    = 1'b0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        resends[cluster] |= resend_mask_q[cluster][slot] && aged[slot][cluster];
      end
    end
  end

  assign resend_pick = (resends & up_i & ~own) != '0;
  assign candidates  = resend_pick ? resends & up_i & ~own :
                                     waiting & up_i & free_i & ~resend_any & ~own;

  pt_rr_arb #(
    .N (MAX_CLUSTERS)
  ) u_cluster_arb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (candidates),
    .advance_i     (pick_load),
    .grant_o       (cluster_grant),
    .grant_index_o (cluster_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q         <= 1'b0;
      chosen_grant_q   <= '0;
      chosen_cluster_q <= '0;
      chosen_resend_q  <= 1'b0;
    end else begin
      chosen_q <= pick_load;
      if (pick_load) begin
        chosen_grant_q   <= cluster_grant;
        chosen_cluster_q <= cluster_pick;
        chosen_resend_q  <= resend_pick;
      end
    end
  end

  // Slots of the chosen destination, and those held by a tracker that must
  // send again. Both are selected by the registered one-hot grant.
  always_comb begin
    resend_column = '0;
    for (int unsigned cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      resend_column |= chosen_grant_q[cluster] ? resend_mask_q[cluster] : '0;
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      column[slot] = (aged[slot] & chosen_grant_q) != '0 &&
                     (!chosen_resend_q || resend_column[slot]);
    end
  end

  // The pick works on a registered copy of the bits, which keeps the
  // distributor's logic out of the path. Slots whose bits rise in one cycle
  // are ordered by number, and a slot takes part in the pick from the cycle
  // after its age is recorded. A slot whose bits rise again for a REQ sent
  // again after HELLO keeps the age it had, so copies go in doorbell order.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      row_any[slot] = pend_q[slot] != '0;
      aged[slot]    = row_any_q[slot] ? pend_q[slot] : '0;
    end
  end

  always_comb begin
    resend_slot = '0;
    for (int unsigned cluster = 0; cluster < MAX_CLUSTERS; cluster++) begin
      resend_slot |= resend_mask_q[cluster];
    end
  end

  assign rise     = row_any & ~row_any_q;
  assign rise_new = rise & ~resend_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q    <= '0;
      row_any_q <= '0;
      older_q   <= '0;
    end else begin
      pend_q    <= pend_i;
      row_any_q <= row_any;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (rise_new[slot]) begin
          for (int unsigned other = 0; other < SLOTS; other++) begin
            if (other != slot) begin
              older_q[other][slot] <= !rise_new[other] || other < slot;
              older_q[slot][other] <= rise_new[other] && slot < other;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      oldest[slot] = column[slot];
      for (int unsigned other = 0; other < SLOTS; other++) begin
        if (column[other] && older_q[other][slot]) begin
          oldest[slot] = 1'b0;
        end
      end
    end
    // Exactly one slot is oldest, so its number is an OR of the positions
    slot_pick = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_pick |= oldest[slot] ? SLOT_W'(slot) : '0;
    end
  end

  assign hello_left = hello_pend_q & ~own;
  assign hello_load = !busy_q && !pick_valid_q && !chosen_q && !head_valid_q &&
                      hello_left != '0 && gen_valid_i;
  assign pick_load  = !busy_q && !pick_valid_q && !chosen_q && !head_valid_q &&
                      hello_left == '0 && candidates != '0;
  assign slot_load  = chosen_q && column != '0;

  // The pick is checked again when it is offered, because the request may
  // have timed out or the tracker gone meanwhile. It is not offered while a
  // matched ACK waits for the distributor, because that ACK can resolve the
  // picked REQ and cancel a copy whose tracker it has already freed.
  always_comb begin
    pick_resend = 1'b0;
    for (int unsigned tracker = 0; tracker < XC_TRACKERS; tracker++) begin
      pick_resend |= resend_i[pick_cluster_q][tracker] &&
                     tracker_slot_i[pick_cluster_q][tracker] == pick_slot_q;
    end
  end

  assign pick_live      = pend_i[pick_slot_q][pick_cluster_q] && up_i[pick_cluster_q] &&
                          (resend_any[pick_cluster_q] ? pick_resend : free_i[pick_cluster_q]);
  assign take_valid_o   = pick_valid_q && pick_live && !answer_wait_i;
  assign take_slot_o    = pick_slot_q;
  assign take_cluster_o = pick_cluster_q;
  assign take           = take_valid_o && take_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      pick_slot_q    <= '0;
      pick_cluster_q <= '0;
    end else if (slot_load) begin
      pick_valid_q   <= 1'b1;
      pick_slot_q    <= slot_pick;
      pick_cluster_q <= chosen_cluster_q;
    end else if (take || !pick_live) begin
      pick_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Tracker
  // ===========================================================================
  assign alloc_valid_o     = take;
  assign alloc_cluster_o   = pick_cluster_q;
  assign alloc_slot_o      = pick_slot_q;
  assign alloc_seq_valid_o = info_q;
  assign alloc_seq_o       = seq_i;

  // ===========================================================================
  // HELLO after reset, one to every other cluster
  // ===========================================================================
  // HELLO travels on the REQ channel, behind every REQ sent before it. It is
  // sent again to a cluster whose HELLO_ACK is still awaited when that
  // cluster's own HELLO arrives.
  always_comb begin
    hello_cluster = '0;
    for (int cluster = MAX_CLUSTERS - 1; cluster >= 0; cluster--) begin
      if (hello_left[cluster]) begin
        hello_cluster = CLUSTER_W'(cluster);
      end
    end
  end

  always_comb begin
    hello_head      = '0;
    hello_head.msg  = XC_MSG_HELLO;
    hello_head.src  = cluster_id_i;
    hello_head.dst  = hello_cluster;
    hello_head.gen  = gen_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hello_pend_q <= '1;
    end else begin
      if (hello_load) begin
        hello_pend_q[hello_cluster] <= 1'b0;
      end
      if (again_valid_i) begin
        hello_pend_q[again_cluster_i] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // REQ head and action reads
  // ===========================================================================
  // The fields of the request arrive the cycle after the take, and the first
  // action is read in that cycle.
  always_comb begin
    req_head         = '0;
    req_head.msg     = XC_MSG_REQ;
    req_head.src     = cluster_id_i;
    req_head.dst     = cluster_q;
    req_head.tracker = tracker_q;
    req_head.seq     = seq_i;
    req_head.count   = 4'(count_i);
    req_head.origin  = origin_i;
    req_head.harts   = harts_i;
  end

  assign count      = info_q ? count_i : count_q;
  assign reads_left = busy_q && read_index_q < count;
  assign read       = reads_left && 32'(act_count) + 32'(read_in_flight_q) < ACT_DEPTH;

  assign act_rd_valid_o = read;
  assign act_rd_slot_o  = slot_q;
  assign act_rd_index_o = ACT_IX_W'(read_index_q);

  // The slot stays allocated until its last action has been read
  assign hold_valid_o = reads_left || read_in_flight_q;
  assign hold_slot_o  = slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q           <= 1'b0;
      info_q           <= 1'b0;
      slot_q           <= '0;
      cluster_q        <= '0;
      tracker_q        <= 1'b0;
      count_q          <= '0;
      read_index_q     <= '0;
      read_in_flight_q <= 1'b0;
      head_valid_q     <= 1'b0;
      head_tail_q      <= 1'b0;
    end else begin
      info_q           <= take;
      read_in_flight_q <= read && act_rd_grant_i;

      if (take) begin
        busy_q       <= 1'b1;
        slot_q       <= pick_slot_q;
        cluster_q    <= pick_cluster_q;
        tracker_q    <= alloc_tracker_i;
        read_index_q <= '0;
      end else if (tail_sent) begin
        busy_q <= 1'b0;
      end

      if (info_q) begin
        count_q <= count_i;
      end
      if (read && act_rd_grant_i) begin
        read_index_q <= read_index_q + 1'b1;
      end

      if (info_q || hello_load) begin
        head_valid_q <= 1'b1;
        head_tail_q  <= hello_load;
      end else if (send && head_valid_q) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (info_q) begin
      head_flit_q <= req_head;
    end else if (hello_load) begin
      head_flit_q <= hello_head;
    end
  end

  // ===========================================================================
  // Actions, two flits each
  // ===========================================================================
  assign act_push            = read_in_flight_q;
  assign act_push_entry.raw  = encode(act_rd_i);
  assign act_push_entry.last = read_index_q == count;

  pt_fifo #(
    .DEPTH (ACT_DEPTH),
    .T     (act_entry_t)
  ) u_actions (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (1'b0),
    .push_valid_i (act_push),
    .push_ready_o (act_push_ready),
    .push_i       (act_push_entry),
    .pop_valid_o  (act_valid),
    .pop_ready_i  (act_pop),
    .pop_o        (act_entry),
    .count_o      (act_count)
  );

  assign flit_valid_o = head_valid_q || act_valid;
  assign flit_o       = head_valid_q ? head_flit_q :
                        half_q ? act_entry.raw[2*XC_FLIT_W-1:XC_FLIT_W] :
                                 act_entry.raw[XC_FLIT_W-1:0];
  assign flit_head_o  = head_valid_q;
  assign flit_tail_o  = head_valid_q ? head_tail_q : half_q && act_entry.last;

  assign send      = flit_valid_o && flit_ready_i;
  assign act_pop   = send && !head_valid_q && half_q;
  assign tail_sent = act_pop && act_entry.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
    end else if (send && !head_valid_q) begin
      half_q <= !half_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_KNOWN(send_valid_known, {take_valid_o, act_rd_valid_o, flit_valid_o, hold_valid_o})
  `PT_ASSERT_STABLE(send_flit_stable, flit_valid_o, flit_ready_i,
                    {flit_o, flit_head_o, flit_tail_o})
  `PT_ASSERT(send_act_room, act_push |-> act_push_ready)
  `PT_ASSERT(send_count, info_q |-> count_i != '0 && count_i <= COUNT_W'(MAX_ACTIONS))
  `PT_ASSERT(send_up, take |-> up_i[pick_cluster_q] && pick_cluster_q != cluster_id_i)
  `PT_ASSERT(send_one_message, take |-> !busy_q && !head_valid_q && !act_valid)
  `PT_ASSERT(send_actions_in_message, act_valid |-> busy_q)
  `PT_ASSERT_ONEHOT0(send_one_oldest, oldest)
  `PT_ASSERT(send_oldest_found, column != '0 |-> oldest != '0)
  `PT_ASSERT(send_chosen_alone, chosen_q |-> !busy_q && !pick_valid_q && !head_valid_q)

  `PT_COVER(send_take, take)
  `PT_COVER(send_pick_dropped, pick_valid_q && !pick_live)
  `PT_COVER(send_read_refused, read && !act_rd_grant_i)
  `PT_COVER(send_eight_actions, tail_sent && count_q == COUNT_W'(MAX_ACTIONS))

endmodule
