// =============================================================================
// pt_l1tlb_miss.sv : L1 miss entries and miss request port
// =============================================================================

`include "pt_assert.svh"

module pt_l1tlb_miss
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Live context of the hart, registered at the top
    input pt_hart_ctx_t live_csr_i,

    // Merge compare against the stage 2 request; the access flags of its
    // context take no part
    input  logic       [FULL_VPN_W-1:0] key_vpn_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  pt_wctx_t                    key_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        key_must_walk_i,
    input  pt_access_e                  key_access_i,
    output logic                        join_valid_o,
    output logic       [ MISS_ID_W-1:0] join_id_o,
    output logic                        join_plain_o,
    output logic                        join_walk_o,
    output logic                        free_valid_o,
    output logic       [ MISS_ID_W-1:0] free_id_o,

    // Allocation into the free entry
    input logic                     alloc_valid_i,
    input pt_miss_req_t             alloc_req_i,
    input logic         [TAG_W-1:0] alloc_tag_i,
    input logic         [     11:0] alloc_offset_i,

    // Answer from the L2 slice
    input  logic                         fill_valid_i,
    input  logic         [MISS_ID_W-1:0] fill_id_i,
    input  logic                         fill_retry_i,
    output logic                         fill_stale_o,
    output logic                         fill_lost_o,
    output pt_miss_req_t                 fill_req_o,
    output logic         [    TAG_W-1:0] fill_tag_o,
    output logic         [         11:0] fill_offset_o,

    // Every entry's request and context mark, for the answer checks made
    // beside the lookup
    output pt_miss_req_t [L1_MISSES-1:0] entry_req_o,
    output logic         [L1_MISSES-1:0] entry_lost_o,

    // Shootdown agent
    input  logic                 hold_i,
    input  logic                 epoch_bump_i,
    output logic                 busy_o,
    output logic [L1_MISSES-1:0] entry_busy_o,
    output logic                 starving_o,

    // Miss requests to the L2 slice
    output logic         miss_valid_o,
    input  logic         miss_ready_i,
    output pt_miss_req_t miss_o
);

  localparam int unsigned COUNT_W = $clog2(STALE_LIMIT + 1);

  // Entry states: SEND waits for the request port, WAIT for the answer, and
  // HELD for the end of a hold after a stale answer.
  localparam logic [1:0] MISS_FREE = 2'd0;
  localparam logic [1:0] MISS_SEND = 2'd1;
  localparam logic [1:0] MISS_WAIT = 2'd2;
  localparam logic [1:0] MISS_HELD = 2'd3;

  logic         [L1_MISSES-1:0][        1:0] state_q;
  logic         [L1_MISSES-1:0][        1:0] state_d;
  logic         [L1_MISSES-1:0]              stale_q;
  logic         [L1_MISSES-1:0]              stale_d;
  logic         [L1_MISSES-1:0]              lost_q;
  logic         [L1_MISSES-1:0]              lost_d;
  logic         [L1_MISSES-1:0]              ctx_gone;
  logic         [L1_MISSES-1:0][COUNT_W-1:0] count_q;
  logic         [L1_MISSES-1:0][COUNT_W-1:0] count_d;
  pt_miss_req_t [L1_MISSES-1:0]              req_q;
  logic         [L1_MISSES-1:0][  TAG_W-1:0] tag_q;
  logic         [L1_MISSES-1:0][       11:0] offset_q;

  logic         [L1_MISSES-1:0]              busy;
  logic         [L1_MISSES-1:0]              send;
  logic         [MISS_ID_W-1:0]              send_id;
  logic                                      load;

  always_comb begin
    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      busy[id] = state_q[id] != MISS_FREE;
      send[id] = state_q[id] == MISS_SEND;
    end
  end

  // ---------------------------------------------------------------------------
  // Context marks
  // ---------------------------------------------------------------------------
  // An entry whose sampled context is no longer the hart's live one is marked
  // until it is allocated again. Its answer still goes out but is not
  // written, and no request joins it. The mark is registered behind a live
  // view that the top registers too, so it is set one or two cycles after a
  // change, and the merge compare below does not rely on it.
  always_comb begin
    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      ctx_gone[id] = busy[id] && !pt_ctx_live(req_q[id].ctx, live_csr_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Merge compare
  // ---------------------------------------------------------------------------
  // A request joins an entry of the same 4 KiB page whose sampled context has
  // the same page tables: MODE, ASID or VMID and root of every register that
  // the translation uses. A request of a new context can then never take the
  // answer of the old tables, even before the entry is marked. A must-walk
  // miss also needs the same access type.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_tables(input pt_wctx_t a, input pt_wctx_t b);
    logic same;
    same = a.virt == b.virt && a.s_mode == b.s_mode && a.asid == b.asid && a.s_root == b.s_root;
    if (a.virt) begin
      same &= a.g_mode == b.g_mode && a.vmid == b.vmid && a.g_root == b.g_root;
    end
    return same;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Both outcomes of the must-walk bit are compared, and the bit, which comes
  // late from the stage 2 check, only selects between them.
  logic [L1_MISSES-1:0] join_plain;
  logic [L1_MISSES-1:0] join_walk;
  logic                 plain_valid;
  logic [MISS_ID_W-1:0] plain_id;
  logic                 walk_valid;
  logic [MISS_ID_W-1:0] walk_id;

  always_comb begin
    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      logic page_match;
      page_match = busy[id] && !lost_q[id]
                && req_q[id].vpn == key_vpn_i
                && same_tables(req_q[id].ctx, key_ctx_i);
      join_plain[id] = page_match && !req_q[id].must_walk;
      join_walk[id]  = page_match && req_q[id].must_walk && req_q[id].access == key_access_i;
    end
  end

  always_comb begin
    plain_valid  = 1'b0;
    plain_id     = '0;
    walk_valid   = 1'b0;
    walk_id      = '0;
    free_valid_o = 1'b0;
    free_id_o    = '0;
    for (int id = L1_MISSES - 1; id >= 0; id--) begin
      if (join_plain[id]) begin
        plain_valid = 1'b1;
        plain_id    = MISS_ID_W'(id);
      end
      if (join_walk[id]) begin
        walk_valid = 1'b1;
        walk_id    = MISS_ID_W'(id);
      end
      if (!busy[id]) begin
        free_valid_o = 1'b1;
        free_id_o    = MISS_ID_W'(id);
      end
    end
  end

  assign join_valid_o = key_must_walk_i ? walk_valid : plain_valid;
  assign join_id_o    = key_must_walk_i ? walk_id : plain_id;
  assign join_plain_o = plain_valid;
  assign join_walk_o  = walk_valid;

  // ---------------------------------------------------------------------------
  // Answer lookup
  // ---------------------------------------------------------------------------
  assign fill_stale_o  = stale_q[fill_id_i] || epoch_bump_i;
  assign fill_lost_o   = lost_q[fill_id_i];
  assign fill_req_o    = req_q[fill_id_i];
  assign fill_tag_o    = tag_q[fill_id_i];
  assign fill_offset_o = offset_q[fill_id_i];
  assign entry_req_o   = req_q;
  assign entry_lost_o  = lost_q;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  // Entries take turns for the L2 port. A fixed order let the low entries,
  // refilled by new misses, keep one entry waiting while the slice was full.
  logic [L1_MISSES-1:0] send_grant;

  pt_rr_arb #(
      .N(L1_MISSES)
  ) u_send_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (send),
      .advance_i    (load),
      .grant_o      (send_grant),
      .grant_index_o(send_id)
  );

  assign load = (!miss_valid_o || miss_ready_i) && send != '0;

  always_comb begin
    state_d = state_q;
    stale_d = stale_q;
    count_d = count_q;
    lost_d  = lost_q | ctx_gone;

    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      if (load && send_grant[id]) begin
        state_d[id] = MISS_WAIT;
      end
    end

    // A bump marks every entry whose request is already on its way
    if (epoch_bump_i) begin
      for (int unsigned id = 0; id < L1_MISSES; id++) begin
        if (state_q[id] == MISS_WAIT) begin
          stale_d[id] = 1'b1;
          if (count_q[id] != COUNT_W'(STALE_LIMIT)) begin
            count_d[id] = count_q[id] + 1'b1;
          end
        end
      end
    end

    // A stale entry keeps its waiters and asks again after the hold. A RETRY
    // does the same and counts like a stale mark, because a walk ended by a
    // shootdown must not restart the count of its miss.
    if (fill_valid_i) begin
      stale_d[fill_id_i] = 1'b0;
      if (fill_stale_o) begin
        state_d[fill_id_i] = MISS_HELD;
      end else if (fill_retry_i) begin
        state_d[fill_id_i] = MISS_HELD;
        if (count_q[fill_id_i] != COUNT_W'(STALE_LIMIT)) begin
          count_d[fill_id_i] = count_q[fill_id_i] + 1'b1;
        end
      end else begin
        state_d[fill_id_i] = MISS_FREE;
        count_d[fill_id_i] = '0;
      end
    end

    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      if (state_q[id] == MISS_HELD && !hold_i) begin
        state_d[id] = MISS_SEND;
      end
    end

    if (alloc_valid_i) begin
      state_d[free_id_o] = MISS_SEND;
      stale_d[free_id_o] = 1'b0;
      count_d[free_id_o] = '0;
      lost_d[free_id_o]  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      stale_q <= '0;
      count_q <= '0;
      lost_q  <= '0;
    end else begin
      state_q <= state_d;
      stale_q <= stale_d;
      count_q <= count_d;
      lost_q  <= lost_d;
    end
  end

  // The free entry takes the stage 2 request in every cycle, so the late
  // allocation strobe drives only the entry state. Nothing reads a free entry.
  always_ff @(posedge clk_i) begin
    if (free_valid_o) begin
      req_q[free_id_o]    <= alloc_req_i;
      req_q[free_id_o].id <= free_id_o;
      tag_q[free_id_o]    <= alloc_tag_i;
      offset_q[free_id_o] <= alloc_offset_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_valid_o <= 1'b0;
    end else if (load) begin
      miss_valid_o <= 1'b1;
    end else if (miss_ready_i) begin
      miss_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      miss_o <= req_q[send_id];
    end
  end

  assign busy_o       = busy != '0;
  assign entry_busy_o = busy;

  always_comb begin
    starving_o = 1'b0;
    for (int unsigned id = 0; id < L1_MISSES; id++) begin
      starving_o |= count_q[id] == COUNT_W'(STALE_LIMIT);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef PT_ASSERTIONS_ON
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int unsigned first = 0; first < L1_MISSES; first++) begin
      for (int unsigned second = first + 1; second < L1_MISSES; second++) begin
        duplicate |= busy[first] && busy[second] && !lost_q[first] && !lost_q[second]
                  && req_q[first].vpn == req_q[second].vpn
                  && same_tables(req_q[first].ctx, req_q[second].ctx)
                  && req_q[first].must_walk == req_q[second].must_walk
                  && (!req_q[first].must_walk || req_q[first].access == req_q[second].access);
      end
    end
  end
`endif

  `PT_ASSERT(miss_no_duplicate, !duplicate)
  `PT_ASSERT(miss_no_join_lost, join_valid_o |-> !lost_q[join_id_o])
  `PT_ASSERT(miss_alloc_free, alloc_valid_i |-> free_valid_o && !join_valid_o)
  `PT_ASSERT(miss_fill_waiting, fill_valid_i |-> state_q[fill_id_i] == MISS_WAIT)
  `PT_ASSERT(miss_fill_sent, fill_valid_i && miss_valid_o |-> miss_o.id != fill_id_i)
  `PT_ASSERT_STABLE(miss_handshake_stable, miss_valid_o, miss_ready_i, miss_o)
  `PT_ASSERT_KNOWN(miss_valid_known, miss_valid_o)

  for (genvar id = 0; id < L1_MISSES; id++) begin : g_lost
    `PT_ASSERT(miss_lost_marked, ctx_gone[id] |=> lost_q[id])
  end

endmodule
