// =============================================================================
// pt_l2tlb_mshr.sv : L2 miss registers, waiters and walk requests
// =============================================================================

`include "pt_assert.svh"

module pt_l2tlb_mshr
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_l2tlb_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which lint reads as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic hold_i,
    input logic epoch_bump_i,

    // Actions applied to the slice, for the scope of the window's marks
    input logic       purge_valid_i,
    input pt_action_t purge_action_i,

    // Live context of the hart, registered at the top
    input pt_hart_ctx_t live_csr_i,

    // Page and context of a fill entering S1
    input  logic     [ MSHR_ID_W-1:0] s1_id_i,
    output logic     [FULL_VPN_W-1:0] s1_vpn_o,
    output pt_wctx_t                  s1_ctx_o,

    // Lookup in S3, compared with the MSHRs a cycle ahead of S4. Its waiter
    // fields are read in S4.
    // verilator lint_off UNUSEDSIGNAL
    input pt_miss_req_t s3_miss_i,
    // verilator lint_on UNUSEDSIGNAL

    // S4 lookup that missed
    input logic         miss_valid_i,
    input logic         miss_port_d_i,
    input pt_miss_req_t miss_i,
    output logic        miss_join_o,

    // S4 fill
    input  logic                       fill_valid_i,
    input  logic       [MSHR_ID_W-1:0] fill_id_i,
    output logic       [L1_MISSES-1:0] fill_iwait_o,
    output logic       [L1_MISSES-1:0] fill_dwait_o,
    output logic                       fill_stale_o,
    output logic                       fill_lost_o,
    output pt_access_e [L1_MISSES-1:0] iwait_access_o,
    output logic       [L1_MISSES-1:0] iwait_priv_u_o,
    output logic       [L1_MISSES-1:0] iwait_hlvx_o,
    output pt_access_e [L1_MISSES-1:0] dwait_access_o,
    output logic       [L1_MISSES-1:0] dwait_priv_u_o,
    output logic       [L1_MISSES-1:0] dwait_hlvx_o,

    // Result kind and page of the fill in S3, checked in S4
    input pt_result_e s3_result_i,
    input pt_pgsize_e s3_size_i,
    input logic       s3_frag_i,

    // Walk result at the head of the result buffer, dropped without a
    // pipeline slot when its MSHR is stale or the window covered it
    input  logic       [MSHR_ID_W-1:0] drop_id_i,
    input  pt_result_e                 drop_result_i,
    input  pt_pgsize_e                 drop_size_i,
    input  logic                       drop_frag_i,
    output logic                       drop_stale_o,
    input  logic                       drop_valid_i,

    // Stale MSHR without a walk in flight, retired through the pipeline
    output logic                 retire_valid_o,
    output logic [MSHR_ID_W-1:0] retire_id_o,
    input  logic                 retire_grant_i,

    // Walker
    output logic         walk_valid_o,
    input  logic         walk_ready_i,
    output pt_walk_req_t walk_o,

    // Epoch count
    output logic [EPOCH_W-1:0] epoch_o,

    // Status
    output logic full_o,
    output logic any_valid_o,
    output logic starving_o
);

  localparam int unsigned STALE_CNT_W = $clog2(STALE_LIMIT + 1);
  localparam int unsigned PAGE_LEVELS = 5;
  localparam int unsigned LEVEL_BITS = 9;
  localparam int unsigned LAST_LOW_W = 12;

  typedef struct packed {
    logic [FULL_VPN_W-1:0] vpn;
    pt_access_e access;
    logic                  priv_u;
    logic                  hlvx;
    logic                  must_walk;
    pt_wctx_t              ctx;
  } mshr_t;

  logic       [   L2_MSHRS-1:0] valid_q;
  logic       [   L2_MSHRS-1:0] issued_q;
  logic       [   L2_MSHRS-1:0] stale_q;
  logic       [   L2_MSHRS-1:0] retiring_q;
  logic       [   L2_MSHRS-1:0] lost_q;
  logic       [   L2_MSHRS-1:0] shut_q;
  logic       [   L2_MSHRS-1:0] open_q;
  logic       [   L2_MSHRS-1:0] whole_q;
  logic       [   L2_MSHRS-1:0] ranged_q;
  logic       [   L2_MSHRS-1:0] scoped_q;
  pt_pgsize_e [   L2_MSHRS-1:0] scope_size_q;
  logic       [   L2_MSHRS-1:0] ctx_gone;
  logic       [STALE_CNT_W-1:0] stale_count_q     [L2_MSHRS];
  logic       [  L1_MISSES-1:0] iwait_q           [L2_MSHRS];
  logic       [  L1_MISSES-1:0] dwait_q           [L2_MSHRS];
  mshr_t                        mshr_q            [L2_MSHRS];

  // Waiter attributes, one per L1 miss entry
  pt_access_e [  L1_MISSES-1:0] iwait_access_q;
  logic       [  L1_MISSES-1:0] iwait_priv_u_q;
  logic       [  L1_MISSES-1:0] iwait_hlvx_q;
  pt_access_e [  L1_MISSES-1:0] dwait_access_q;
  logic       [  L1_MISSES-1:0] dwait_priv_u_q;
  logic       [  L1_MISSES-1:0] dwait_hlvx_q;

  logic                         walk_pending_q;
  pt_walk_req_t                 walk_q;
  logic       [    EPOCH_W-1:0] epoch_q;

  logic       [   L2_MSHRS-1:0] early_match;
  logic       [   L2_MSHRS-1:0] early_match_q;
  logic                         same_as_s4;
  logic       [   L2_MSHRS-1:0] join_match;
  logic       [   L2_MSHRS-1:0] free_onehot;
  logic       [  MSHR_ID_W-1:0] join_id;
  logic       [  MSHR_ID_W-1:0] alloc_id;
  logic                         do_join;
  logic                         do_alloc;
  logic       [  MSHR_ID_W-1:0] target_id;
  logic       [   L2_MSHRS-1:0] issue_candidates;
  logic       [  MSHR_ID_W-1:0] issue_id;
  logic                         issue;
  logic       [   L2_MSHRS-1:0] retire_candidates;

  // ---------------------------------------------------------------------------
  // Join or allocate
  // ---------------------------------------------------------------------------
  // A must-walk miss joins only must-walk misses of its own access type
  function automatic logic same_walk(input logic [FULL_VPN_W-1:0] vpn, input pt_wctx_t ctx,
                                     input logic must_walk, input pt_access_e access,
                                     input logic [FULL_VPN_W-1:0] miss_vpn,
                                     input pt_wctx_t miss_ctx, input logic miss_must_walk,
                                     input pt_access_e miss_access);
    return vpn == miss_vpn && ctx == miss_ctx && must_walk == miss_must_walk
           && (!miss_must_walk || access == miss_access);
  endfunction

  // The page and context compare runs in S3 and is registered, which keeps it
  // off the allocation path in S4. The MSHR that S4 allocates in the same
  // cycle is compared with S4's miss instead of its old contents.
  always_comb begin
    for (int unsigned i = 0; i < L2_MSHRS; i++) begin
      early_match[i] = same_walk(mshr_q[i].vpn, mshr_q[i].ctx, mshr_q[i].must_walk,
                                 mshr_q[i].access, s3_miss_i.vpn, s3_miss_i.ctx,
                                 s3_miss_i.must_walk, s3_miss_i.access);
    end
  end

  assign same_as_s4 = same_walk(miss_i.vpn, miss_i.ctx, miss_i.must_walk, miss_i.access,
                                s3_miss_i.vpn, s3_miss_i.ctx, s3_miss_i.must_walk,
                                s3_miss_i.access);

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < L2_MSHRS; i++) begin
      if (do_alloc && alloc_id == MSHR_ID_W'(i)) begin
        early_match_q[i] <= same_as_s4;
      end else begin
        early_match_q[i] <= early_match[i];
      end
    end
  end

  // An MSHR that a window has met takes no new waiters, because its answer
  // may be dropped or may come from a walk older than the window
  assign join_match  = early_match_q & valid_q & ~stale_q & ~shut_q;

  assign free_onehot = ~valid_q & (valid_q + 1'b1);

  always_comb begin
    join_id  = '0;
    alloc_id = '0;
    for (int unsigned i = 0; i < L2_MSHRS; i++) begin
      if (join_match[i]) begin
        join_id = MSHR_ID_W'(i);
      end
      if (free_onehot[i]) begin
        alloc_id = MSHR_ID_W'(i);
      end
    end
  end

  assign do_join          = miss_valid_i && join_match != '0;
  assign do_alloc         = miss_valid_i && join_match == '0;
  assign miss_join_o      = do_join;
  assign target_id        = do_join ? join_id : alloc_id;

  // ---------------------------------------------------------------------------
  // Walk request
  // ---------------------------------------------------------------------------
  assign issue_candidates = valid_q & ~issued_q & ~stale_q;
  assign issue            = !walk_pending_q && !hold_i && issue_candidates != '0;

  // MSHRs take turns for the walker. With a fixed order, low MSHRs refilled
  // by new misses kept a high one from ever being sent under load.
  logic [L2_MSHRS-1:0] issue_grant;

  pt_rr_arb #(
      .N(L2_MSHRS)
  ) u_issue_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (issue_candidates),
      .advance_i    (issue),
      .grant_o      (issue_grant),
      .grant_index_o(issue_id)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pending_q <= 1'b0;
    end else if (issue) begin
      walk_pending_q <= 1'b1;
    end else if (walk_ready_i) begin
      walk_pending_q <= 1'b0;
    end
  end

  // The request carries the epoch of the cycle it is formed in and keeps it
  // while it waits, so a bump in between makes the walker answer it stale.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      walk_q.id     <= issue_id;
      walk_q.epoch  <= epoch_q;
      walk_q.vpn    <= mshr_q[issue_id].vpn;
      walk_q.access <= mshr_q[issue_id].access;
      walk_q.priv_u <= mshr_q[issue_id].priv_u;
      walk_q.hlvx   <= mshr_q[issue_id].hlvx;
      walk_q.ctx    <= mshr_q[issue_id].ctx;
    end
  end

  assign walk_valid_o = walk_pending_q;
  assign walk_o       = walk_q;

  // ---------------------------------------------------------------------------
  // Epoch count
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (epoch_bump_i) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  assign epoch_o = epoch_q;

  // ---------------------------------------------------------------------------
  // Window scope
  // ---------------------------------------------------------------------------
  // The bump marks every valid MSHR stale and open, before the window's
  // actions reach the slice. An open MSHR stays stale until the hold falls,
  // when every action of the window has been compared with it. If all of them
  // were ADDR actions, the stale mark is then cleared and the MSHR keeps the
  // smallest page size at which one of them overlapped its page in its
  // context. Its result is dropped if the result's page is at least that
  // large, since only such a page can hold a covered translation. A fault, a
  // retry or a fragment is dropped whatever its size.
  logic                           action_valid_q;
  pt_action_t                     action_q;
  logic                           range_valid_q;
  logic                           range_addr_q;
  pt_action_t                     range_action_q;
  logic       [        VPN_W-1:0] range_last_q;
  logic       [   LAST_LOW_W:0] last_low_q;
  logic       [     L2_MSHRS-1:0] range_hit;
  pt_pgsize_e [     L2_MSHRS-1:0] range_size;
  logic                           scope_busy;
  logic       [     L2_MSHRS-1:0] window_end;
  pt_result_e                     s4_result_q;
  pt_pgsize_e                     s4_size_q;
  logic                           s4_frag_q;

  // The context and the action take part only
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic in_context(input pt_wctx_t ctx, input pt_action_t action);
    logic scope;
    scope = action.scope_vs ? HYP && ctx.virt && ctx.vmid == action.vmid : !ctx.virt;
    return scope && (!action.use_asid || ctx.asid == action.asid);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic covered(input logic scoped, input pt_pgsize_e scope_size,
                                   input pt_result_e result, input pt_pgsize_e size,
                                   input logic frag);
    return scoped && (result != RES_LEAF || frag || size >= scope_size);
  endfunction

  // Action taken, then its last page, then the compare with every MSHR. The
  // last page's low bits and their carry are summed as the action is taken,
  // so the second cycle only increments the upper bits. An ADDR action has at
  // least one page, and no other kind reads the last page.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      action_valid_q <= 1'b0;
      action_q       <= '0;
      last_low_q     <= '0;
      range_valid_q  <= 1'b0;
      range_addr_q   <= 1'b0;
      range_action_q <= '0;
      range_last_q   <= '0;
    end else begin
      action_valid_q <= purge_valid_i;
      range_valid_q  <= action_valid_q;
      if (purge_valid_i) begin
        action_q   <= purge_action_i;
        last_low_q <= (LAST_LOW_W + 1)'(purge_action_i.vpn[LAST_LOW_W-1:0])
                    + (LAST_LOW_W + 1)'(purge_action_i.pages) - (LAST_LOW_W + 1)'(1);
      end
      if (action_valid_q) begin
        range_addr_q   <= action_q.kind == SD_ADDR;
        range_action_q <= action_q;
        range_last_q   <= {action_q.vpn[VPN_W-1:LAST_LOW_W]
                               + (VPN_W - LAST_LOW_W)'(last_low_q[LAST_LOW_W]),
                           last_low_q[LAST_LOW_W-1:0]};
      end
    end
  end

  // The page numbers of the TLB tag are compared, as in the arrays' own purge
  always_comb begin
    for (int unsigned i = 0; i < L2_MSHRS; i++) begin
      logic [VPN_W-1:0] page;
      logic [VPN_W-1:0] first;
      page          = mshr_q[i].vpn[VPN_W-1:0];
      first         = range_action_q.vpn[VPN_W-1:0];
      range_hit[i]  = 1'b0;
      range_size[i] = PG_256T;
      for (int level = PAGE_LEVELS - 1; level >= 0; level--) begin
        if ((page >> (LEVEL_BITS * level)) >= (first >> (LEVEL_BITS * level))
            && (page >> (LEVEL_BITS * level)) <= (range_last_q >> (LEVEL_BITS * level))) begin
          range_hit[i]  = 1'b1;
          range_size[i] = pt_pgsize_e'(level);
        end
      end
      range_hit[i] = range_hit[i] && in_context(mshr_q[i].ctx, range_action_q);
    end
  end

  assign scope_busy = purge_valid_i || action_valid_q || range_valid_q;

  always_comb begin
    for (int unsigned i = 0; i < L2_MSHRS; i++) begin
      window_end[i] = open_q[i] && !hold_i && !epoch_bump_i && !scope_busy;
    end
  end

  // Kind and page of the fill in S4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_result_q <= RES_LEAF;
      s4_size_q   <= PG_4K;
      s4_frag_q   <= 1'b0;
    end else begin
      s4_result_q <= s3_result_i;
      s4_size_q   <= s3_size_i;
      s4_frag_q   <= s3_frag_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement of stale MSHRs without a walk in flight
  // ---------------------------------------------------------------------------
  // A stale MSHR stays issued until its own walk result comes back, however
  // long that walk takes, so it never has two walks out. The result is then
  // dropped without a pipeline slot and the MSHR retires like one never sent.
  // A covered result is dropped the same way, and its MSHR asks again.
  assign drop_stale_o = valid_q[drop_id_i] && issued_q[drop_id_i]
      && (stale_q[drop_id_i] || covered(scoped_q[drop_id_i], scope_size_q[drop_id_i],
                                        drop_result_i, drop_size_i, drop_frag_i));

  assign retire_candidates = valid_q & stale_q & ~issued_q & ~retiring_q;
  assign retire_valid_o    = retire_candidates != '0;

  always_comb begin
    retire_id_o = '0;
    for (int i = L2_MSHRS - 1; i >= 0; i--) begin
      if (retire_candidates[i]) begin
        retire_id_o = MSHR_ID_W'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context marks
  // ---------------------------------------------------------------------------
  // An MSHR whose sampled context is no longer the hart's live one is marked
  // until it is allocated again, and its fill answers without a write. The
  // compare is registered, so the mark follows the live view by a cycle.
  always_comb begin
    for (int unsigned i = 0; i < L2_MSHRS; i++) begin
      ctx_gone[i] = valid_q[i] && !pt_ctx_live(mshr_q[i].ctx, live_csr_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      lost_q <= (lost_q | ctx_gone) & ~(do_alloc ? L2_MSHRS'(1) << alloc_id : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // MSHR state
  // ---------------------------------------------------------------------------
  // A stale MSHR whose walk was not asked for yet is never sent. It goes
  // down the pipeline as a retry instead, which saves a walk whose result
  // would be dropped. A dropped result makes its MSHR unissued, so it retires
  // the same way if stale and asks again otherwise.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      issued_q     <= '0;
      stale_q      <= '0;
      retiring_q   <= '0;
      shut_q       <= '0;
      open_q       <= '0;
      whole_q      <= '0;
      ranged_q     <= '0;
      scoped_q     <= '0;
      scope_size_q <= '{default: PG_256T};
      for (int unsigned i = 0; i < L2_MSHRS; i++) begin
        stale_count_q[i] <= '0;
        iwait_q[i]       <= '0;
        dwait_q[i]       <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < L2_MSHRS; i++) begin
        if (issue && issue_grant[i]) begin
          issued_q[i] <= 1'b1;
          scoped_q[i] <= 1'b0;
        end
        if (drop_valid_i && drop_id_i == MSHR_ID_W'(i)) begin
          issued_q[i] <= 1'b0;
        end
        if (retire_grant_i && retire_id_o == MSHR_ID_W'(i)) begin
          retiring_q[i] <= 1'b1;
        end
        if (epoch_bump_i && valid_q[i]) begin
          stale_q[i] <= 1'b1;
          shut_q[i]  <= 1'b1;
          open_q[i]  <= 1'b1;
          // A mark that an earlier window left stays, since that window's
          // actions are not compared again
          if (!open_q[i]) begin
            whole_q[i]  <= stale_q[i];
            ranged_q[i] <= 1'b0;
          end
          if (stale_count_q[i] != STALE_CNT_W'(STALE_LIMIT)) begin
            stale_count_q[i] <= stale_count_q[i] + 1'b1;
          end
        end

        // Actions of the open window
        if (range_valid_q && open_q[i]) begin
          if (!range_addr_q) begin
            whole_q[i] <= 1'b1;
          end else begin
            ranged_q[i] <= 1'b1;
          end
          if (range_addr_q && range_hit[i]) begin
            scoped_q[i] <= 1'b1;
            if (!scoped_q[i] || range_size[i] < scope_size_q[i]) begin
              scope_size_q[i] <= range_size[i];
            end
          end
        end

        if (window_end[i]) begin
          open_q[i] <= 1'b0;
          if (ranged_q[i] && !whole_q[i] && !retiring_q[i]
              && !(retire_grant_i && retire_id_o == MSHR_ID_W'(i))) begin
            stale_q[i] <= 1'b0;
          end
        end
        if (fill_valid_i && fill_id_i == MSHR_ID_W'(i)) begin
          valid_q[i]       <= 1'b0;
          issued_q[i]      <= 1'b0;
          stale_q[i]       <= 1'b0;
          retiring_q[i]    <= 1'b0;
          shut_q[i]        <= 1'b0;
          open_q[i]        <= 1'b0;
          scoped_q[i]      <= 1'b0;
          stale_count_q[i] <= '0;
          iwait_q[i]       <= '0;
          dwait_q[i]       <= '0;
        end
        if ((do_join || do_alloc) && target_id == MSHR_ID_W'(i)) begin
          valid_q[i] <= 1'b1;
          if (miss_port_d_i) begin
            dwait_q[i][miss_i.id] <= 1'b1;
          end else begin
            iwait_q[i][miss_i.id] <= 1'b1;
          end
        end
      end
    end
  end

  // Page, context and first requester, held while the MSHR is valid
  always_ff @(posedge clk_i) begin
    if (do_alloc) begin
      mshr_q[alloc_id].vpn       <= miss_i.vpn;
      mshr_q[alloc_id].access    <= miss_i.access;
      mshr_q[alloc_id].priv_u    <= miss_i.priv_u;
      mshr_q[alloc_id].hlvx      <= miss_i.hlvx;
      mshr_q[alloc_id].must_walk <= miss_i.must_walk;
      mshr_q[alloc_id].ctx       <= miss_i.ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iwait_access_q <= '{default: ACC_FETCH};
      iwait_priv_u_q <= '0;
      iwait_hlvx_q   <= '0;
      dwait_access_q <= '{default: ACC_FETCH};
      dwait_priv_u_q <= '0;
      dwait_hlvx_q   <= '0;
    end else if (miss_valid_i) begin
      if (miss_port_d_i) begin
        dwait_access_q[miss_i.id] <= miss_i.access;
        dwait_priv_u_q[miss_i.id] <= miss_i.priv_u;
        dwait_hlvx_q[miss_i.id]   <= miss_i.hlvx;
      end else begin
        iwait_access_q[miss_i.id] <= miss_i.access;
        iwait_priv_u_q[miss_i.id] <= miss_i.priv_u;
        iwait_hlvx_q[miss_i.id]   <= miss_i.hlvx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign s1_vpn_o       = mshr_q[s1_id_i].vpn;
  assign s1_ctx_o       = mshr_q[s1_id_i].ctx;

  assign fill_iwait_o   = iwait_q[fill_id_i];
  assign fill_dwait_o   = dwait_q[fill_id_i];
  assign fill_stale_o   = stale_q[fill_id_i] || epoch_bump_i
      || covered(scoped_q[fill_id_i], scope_size_q[fill_id_i], s4_result_q, s4_size_q, s4_frag_q);
  assign fill_lost_o    = lost_q[fill_id_i];
  assign iwait_access_o = iwait_access_q;
  assign iwait_priv_u_o = iwait_priv_u_q;
  assign iwait_hlvx_o   = iwait_hlvx_q;
  assign dwait_access_o = dwait_access_q;
  assign dwait_priv_u_o = dwait_priv_u_q;
  assign dwait_hlvx_o   = dwait_hlvx_q;

  assign full_o         = valid_q == '1;
  assign any_valid_o    = valid_q != '0;

  always_comb begin
    starving_o = 1'b0;
    for (int unsigned i = 0; i < L2_MSHRS; i++) begin
      starving_o |= valid_q[i] && stale_count_q[i] >= STALE_CNT_W'(STALE_LIMIT);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Each MSHR holds at least one waiter and each port has L1_MISSES entries,
  // so a miss always finds a free MSHR when it reaches S4.
  `PT_STATIC_ASSERT(mshr_enough_for_waiters, 2 * L1_MISSES <= L2_MSHRS)

  `PT_ASSERT(mshr_alloc_has_free, do_alloc |-> free_onehot != '0)
  `PT_ASSERT_ONEHOT0(mshr_join_unique, join_match)
  `PT_ASSERT(mshr_fill_valid,
             fill_valid_i |-> valid_q[fill_id_i] && (issued_q[fill_id_i] || retiring_q[fill_id_i]))
  `PT_ASSERT(mshr_retire_unissued, retire_grant_i |-> retire_valid_o)
  `PT_ASSERT(mshr_drop_stale, drop_valid_i |-> drop_stale_o)
  `PT_ASSERT(mshr_drop_not_fill, !(drop_valid_i && fill_valid_i && fill_id_i == drop_id_i))
  `PT_ASSERT(mshr_issue_fresh, issue |-> !stale_q[issue_id])
  `PT_ASSERT(mshr_one_walk_out, issue |-> valid_q[issue_id] && !issued_q[issue_id])
  `PT_ASSERT(mshr_walk_payload_held, walk_valid_o |-> valid_q[walk_o.id] && issued_q[walk_o.id]
                                                   && walk_o.vpn == mshr_q[walk_o.id].vpn
                                                   && walk_o.ctx == mshr_q[walk_o.id].ctx)
  `PT_ASSERT(mshr_fill_has_waiter, fill_valid_i |-> (fill_iwait_o | fill_dwait_o) != '0)
  `PT_ASSERT(mshr_open_is_stale, (open_q & valid_q & ~stale_q) == '0)
  `PT_ASSERT(mshr_open_is_shut, (open_q & ~shut_q) == '0)
  `PT_ASSERT(mshr_addr_has_pages, action_valid_q && action_q.kind == SD_ADDR |-> action_q.pages != '0)
  `PT_ASSERT(mshr_last_page, range_valid_q && range_addr_q
                             |-> range_last_q == range_action_q.vpn[VPN_W-1:0]
                                 + VPN_W'(range_action_q.pages) - VPN_W'(1))
  `PT_COVER(mshr_walk_kept_past_window, (window_end & ranged_q & ~whole_q & issued_q) != '0)
  `PT_COVER(mshr_covered_result_dropped, drop_valid_i && !stale_q[drop_id_i])
  `PT_ASSERT(mshr_miss_or_fill, !(miss_valid_i && fill_valid_i))
  `PT_ASSERT_STABLE(mshr_walk_stable, walk_valid_o, walk_ready_i, walk_o)
  `PT_ASSERT_KNOWN(mshr_walk_valid_known, walk_valid_o)

  for (genvar i = 0; i < L2_MSHRS; i++) begin : g_lost
    `PT_ASSERT(mshr_lost_marked, ctx_gone[i] |=> lost_q[i])
  end

  // An issued MSHR, stale or not, stays issued and valid until its result
  // is dropped or reaches S4
  for (genvar i = 0; i < L2_MSHRS; i++) begin : g_issued
    `PT_ASSERT(mshr_issued_until_result,
               issued_q[i] && !(drop_valid_i && drop_id_i == MSHR_ID_W'(i))
               && !(fill_valid_i && fill_id_i == MSHR_ID_W'(i)) |=> issued_q[i] && valid_q[i])
  end

`ifdef PT_ASSERTIONS_ON
  // The registered compare gives the join of a compare made in S4
  logic [L2_MSHRS-1:0] late_match;

  always_comb begin
    for (int unsigned i = 0; i < L2_MSHRS; i++) begin
      late_match[i] = valid_q[i] && !stale_q[i] && !shut_q[i]
                      && same_walk(mshr_q[i].vpn, mshr_q[i].ctx, mshr_q[i].must_walk,
                                   mshr_q[i].access, miss_i.vpn, miss_i.ctx,
                                   miss_i.must_walk, miss_i.access);
    end
  end

  `PT_ASSERT(mshr_join_early_exact, miss_valid_i |-> join_match == late_match)
`endif

  for (genvar i = 0; i < L2_MSHRS; i++) begin : g_unique
    for (genvar j = i + 1; j < L2_MSHRS; j++) begin : g_pair
      `PT_ASSERT(mshr_key_unique,
                 !(valid_q[i] && valid_q[j] && !stale_q[i] && !stale_q[j] && !shut_q[i] && !shut_q[j]
                   && mshr_q[i].vpn == mshr_q[j].vpn && mshr_q[i].ctx == mshr_q[j].ctx
                   && mshr_q[i].must_walk == mshr_q[j].must_walk
                   && (!mshr_q[i].must_walk || mshr_q[i].access == mshr_q[j].access)))
    end
  end

endmodule
