// =============================================================================
// fv_l2tlb_mshr.sv : L2 MSHR merge and retirement
// =============================================================================

`include "pt_assert.svh"

module fv_l2tlb_mshr
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       hold_i,
  input logic       epoch_bump_i,
  input logic [2:0] s1_id_i,

  // Live ASID of the hart; the MSHRs' contexts differ in their ASID only
  input logic       live_asid_i,

  // Miss offered by S3 and taken in S4 a cycle later, legal only for a miss
  // entry with nothing outstanding
  input logic       miss_offer_i,
  input logic       miss_port_d_i,
  input logic [1:0] miss_entry_i,
  input logic [1:0] miss_page_i,
  input logic       miss_asid_i,
  input logic       miss_must_walk_i,
  input logic [1:0] miss_access_i,

  // Fill offered by S4, legal only for an MSHR that was walked or retired
  input logic       fill_offer_i,
  input logic [2:0] fill_pick_i,
  input logic       retire_take_i,
  input logic       walk_ready_i,

  // Walk result at the head of the result buffer, dropped when the unit
  // finds its MSHR stale or covered, legal for a walk in flight
  input logic       drop_offer_i,
  input logic [2:0] drop_pick_i
`ifdef FORMAL
  ,
  // MSHR that the window reference follows, taken in the reset cycle
  input logic [2:0] watch_i,

  // Action taken by the slice: ADDR or ASID, first page and page count
  input logic       purge_offer_i,
  input logic       purge_addr_i,
  input logic [1:0] purge_page_i,
  input logic [1:0] purge_pages_i,
  input logic       purge_use_asid_i,
  input logic       purge_asid_i,

  // Kind and page of the result at the buffer head and of the fill in S3
  input logic       drop_leaf_i,
  input logic       drop_big_i,
  input logic       drop_frag_i,
  input logic       s3_leaf_i,
  input logic       s3_big_i,
  input logic       s3_frag_i
`endif
);
  localparam int unsigned PORTS = 2;

`ifndef FORMAL
  // The testbench drives the common inputs only, so these are drawn here
  logic [2:0] watch_i;
  logic       purge_offer_i;
  logic       purge_addr_i;
  logic [1:0] purge_page_i;
  logic [1:0] purge_pages_i;
  logic       purge_use_asid_i;
  logic       purge_asid_i;
  logic       drop_leaf_i;
  logic       drop_big_i;
  logic       drop_frag_i;
  logic       s3_leaf_i;
  logic       s3_big_i;
  logic       s3_frag_i;

  always_ff @(posedge clk_i) begin
    watch_i          <= 3'($urandom);
    purge_offer_i    <= $urandom_range(3) == 0;
    purge_addr_i     <= $urandom_range(3) != 0;
    purge_page_i     <= 2'($urandom);
    purge_pages_i    <= 2'($urandom);
    purge_use_asid_i <= 1'($urandom);
    purge_asid_i     <= 1'($urandom);
    drop_leaf_i      <= $urandom_range(3) != 0;
    drop_big_i       <= 1'($urandom);
    drop_frag_i      <= $urandom_range(7) == 0;
    s3_leaf_i        <= $urandom_range(3) != 0;
    s3_big_i         <= 1'($urandom);
    s3_frag_i        <= $urandom_range(7) == 0;
  end
`endif

  typedef struct packed {
    logic [1:0] page;
    logic       asid;
    logic       must_walk;
    logic [1:0] access;
  } key_t;

  // ---------------------------------------------------------------------------
  // Legal stimulus
  // ---------------------------------------------------------------------------
  logic [PORTS-1:0][L1_MISSES-1:0] outstanding_q;
  key_t [PORTS-1:0][L1_MISSES-1:0] waiter_key_q;
  logic [L2_MSHRS-1:0]             answer_due_q;
  logic [L2_MSHRS-1:0]             walked_q;
  logic [L2_MSHRS-1:0]             retired_q;

  logic         fill_valid;
  logic         drop_valid;
  logic         drop_stale;
  logic         miss_valid;
  pt_miss_req_t s3_miss;
  pt_miss_req_t miss;
  key_t         s3_miss_key;
  key_t         miss_key;
  logic         miss_offer_q;
  logic         miss_port_d_q;

  assign fill_valid = fill_offer_i && answer_due_q[fill_pick_i];
  assign drop_valid = drop_offer_i && drop_stale && walked_q[drop_pick_i] && answer_due_q[drop_pick_i]
                      && !(fill_valid && fill_pick_i == drop_pick_i);
  assign miss_valid = miss_offer_q && !fill_valid && !outstanding_q[miss_port_d_q][miss.id];

  assign s3_miss_key = '{page: miss_page_i, asid: miss_asid_i, must_walk: miss_must_walk_i,
                         access: miss_access_i};

  always_comb begin
    s3_miss           = '0;
    s3_miss.id        = miss_entry_i;
    s3_miss.vpn       = FULL_VPN_W'(miss_page_i);
    s3_miss.access    = pt_access_e'(miss_access_i);
    s3_miss.must_walk = miss_must_walk_i;
    s3_miss.ctx.asid  = ASID_W'(miss_asid_i);
  end

  // The S3 op moves to S4 on every clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_offer_q  <= 1'b0;
      miss_port_d_q <= 1'b0;
      miss          <= '0;
      miss_key      <= '0;
    end else begin
      miss_offer_q  <= miss_offer_i;
      miss_port_d_q <= miss_port_d_i;
      miss          <= s3_miss;
      miss_key      <= s3_miss_key;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic [FULL_VPN_W-1:0]  s1_vpn;
  pt_wctx_t               s1_ctx;
  logic                   miss_join;
  logic [L1_MISSES-1:0]   fill_iwait;
  logic [L1_MISSES-1:0]   fill_dwait;
  logic                   fill_stale;
  logic                   fill_lost;
  pt_hart_ctx_t           live_csr;
  pt_access_e [L1_MISSES-1:0] iwait_access;
  logic [L1_MISSES-1:0]   iwait_priv_u;
  logic [L1_MISSES-1:0]   iwait_hlvx;
  pt_access_e [L1_MISSES-1:0] dwait_access;
  logic [L1_MISSES-1:0]   dwait_priv_u;
  logic [L1_MISSES-1:0]   dwait_hlvx;
  logic                   retire_valid;
  logic [MSHR_ID_W-1:0]   retire_id;
  logic                   retire_grant;
  logic                   walk_valid;
  pt_walk_req_t           walk;
  logic [EPOCH_W-1:0]     epoch;
  logic                   full;
  logic                   any_valid;
  logic                   starving;

  assign retire_grant = retire_take_i && retire_valid;

  // Action, as the agent sends it, and the two result views
  pt_action_t purge_action;
  logic [1:0] purge_count;
  pt_result_e drop_result;
  pt_pgsize_e drop_size;
  pt_result_e s3_result;
  pt_pgsize_e s3_size;

  assign purge_count = purge_pages_i == 2'd0 ? 2'd1 : purge_pages_i;

  always_comb begin
    purge_action          = '0;
    purge_action.kind     = purge_addr_i ? SD_ADDR : SD_ASID;
    purge_action.use_asid = purge_use_asid_i || !purge_addr_i;
    purge_action.asid     = ASID_W'(purge_asid_i);
    purge_action.pages    = 10'(purge_count);
    purge_action.vpn      = FULL_VPN_W'(purge_page_i);
  end

  assign drop_result = drop_leaf_i ? RES_LEAF : RES_RETRY;
  assign drop_size   = drop_big_i ? PG_2M : PG_4K;
  assign s3_result   = s3_leaf_i ? RES_LEAF : RES_RETRY;
  assign s3_size     = s3_big_i ? PG_2M : PG_4K;

  always_comb begin
    live_csr      = '0;
    live_csr.satp = {4'd0, ASID_W'(live_asid_i), 44'd0};
  end

  pt_l2tlb_mshr u_mshr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .hold_i         (hold_i),
    .epoch_bump_i   (epoch_bump_i),
    .purge_valid_i  (purge_offer_i),
    .purge_action_i (purge_action),
    .live_csr_i     (live_csr),
    .s1_id_i        (s1_id_i),
    .s1_vpn_o       (s1_vpn),
    .s1_ctx_o       (s1_ctx),
    .s3_miss_i      (s3_miss),
    .miss_valid_i   (miss_valid),
    .miss_port_d_i  (miss_port_d_q),
    .miss_i         (miss),
    .miss_join_o    (miss_join),
    .fill_valid_i   (fill_valid),
    .fill_id_i      (fill_pick_i),
    .fill_iwait_o   (fill_iwait),
    .fill_dwait_o   (fill_dwait),
    .fill_stale_o   (fill_stale),
    .fill_lost_o    (fill_lost),
    .s3_result_i    (s3_result),
    .s3_size_i      (s3_size),
    .s3_frag_i      (s3_frag_i),
    .iwait_access_o (iwait_access),
    .iwait_priv_u_o (iwait_priv_u),
    .iwait_hlvx_o   (iwait_hlvx),
    .dwait_access_o (dwait_access),
    .dwait_priv_u_o (dwait_priv_u),
    .dwait_hlvx_o   (dwait_hlvx),
    .drop_id_i      (drop_pick_i),
    .drop_result_i  (drop_result),
    .drop_size_i    (drop_big_i ? PG_2M : PG_4K),
    .drop_frag_i    (drop_frag_i),
    .drop_stale_o   (drop_stale),
    .drop_valid_i   (drop_valid),
    .retire_valid_o (retire_valid),
    .retire_id_o    (retire_id),
    .retire_grant_i (retire_grant),
    .walk_valid_o   (walk_valid),
    .walk_ready_i   (walk_ready_i),
    .walk_o         (walk),
    .epoch_o        (epoch),
    .full_o         (full),
    .any_valid_o    (any_valid),
    .starving_o     (starving)
  );

  // ---------------------------------------------------------------------------
  // Reference waiters, walks and answers due
  // ---------------------------------------------------------------------------
  logic                        walk_taken;
  logic [PORTS-1:0][L1_MISSES-1:0] answered;

  assign walk_taken = walk_valid && walk_ready_i;

  always_comb begin
    answered = '0;
    if (fill_valid) begin
      answered[0] = fill_iwait;
      answered[1] = fill_dwait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      answer_due_q  <= '0;
      walked_q      <= '0;
      retired_q     <= '0;
    end else begin
      outstanding_q <= outstanding_q & ~answered;
      if (miss_valid) begin
        outstanding_q[miss_port_d_q][miss.id] <= 1'b1;
      end
      if (walk_taken) begin
        answer_due_q[walk.id] <= 1'b1;
        walked_q[walk.id]     <= 1'b1;
      end
      if (retire_grant) begin
        answer_due_q[retire_id] <= 1'b1;
        retired_q[retire_id]    <= 1'b1;
      end
      // A dropped result leaves its MSHR to retire or ask again, as one
      // never walked
      if (drop_valid) begin
        answer_due_q[drop_pick_i] <= 1'b0;
        walked_q[drop_pick_i]     <= 1'b0;
      end
      if (fill_valid) begin
        answer_due_q[fill_pick_i] <= 1'b0;
        walked_q[fill_pick_i]     <= 1'b0;
        retired_q[fill_pick_i]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (miss_valid) begin
      waiter_key_q[miss_port_d_q][miss.id] <= miss_key;
    end
  end

  // ---------------------------------------------------------------------------
  // MSHR view, read through the hierarchy
  // ---------------------------------------------------------------------------
  logic [L2_MSHRS-1:0] mshr_valid;
  logic [L2_MSHRS-1:0] mshr_stale;
  logic [L2_MSHRS-1:0] mshr_fresh;
  key_t [L2_MSHRS-1:0] mshr_key;
  logic [L2_MSHRS-1:0] mshr_wide;
  logic [PORTS-1:0][L1_MISSES-1:0] mshr_wait [L2_MSHRS];

  for (genvar m = 0; m < L2_MSHRS; m++) begin : g_view
    assign mshr_valid[m]        = u_mshr.valid_q[m];
    assign mshr_stale[m]        = u_mshr.stale_q[m];
    assign mshr_fresh[m]        = u_mshr.valid_q[m] && !u_mshr.stale_q[m] && !u_mshr.shut_q[m];
    assign mshr_key[m].page     = u_mshr.mshr_q[m].vpn[1:0];
    assign mshr_key[m].asid     = u_mshr.mshr_q[m].ctx.asid[0];
    assign mshr_key[m].must_walk = u_mshr.mshr_q[m].must_walk;
    assign mshr_key[m].access   = u_mshr.mshr_q[m].access;
    // Bits that the stimulus always drives to zero must stay zero
    assign mshr_wide[m]         = u_mshr.mshr_q[m].vpn[FULL_VPN_W-1:2] != '0
                                  || u_mshr.mshr_q[m].ctx.asid[ASID_W-1:1] != '0;
    assign mshr_wait[m][0]      = u_mshr.iwait_q[m];
    assign mshr_wait[m][1]      = u_mshr.dwait_q[m];
  end

  function automatic logic same_walk(input key_t a, input key_t b);
    return a.page == b.page && a.asid == b.asid && a.must_walk == b.must_walk
           && (!a.must_walk || a.access == b.access);
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic one_fresh_per_page;
  logic joins_fresh_match;
  logic waiter_held_once;
  logic waiter_page_matches;
  logic no_empty_mshr;
  logic fill_answers_own;
  logic fill_answers_waiting;
  logic walk_once;
  logic walk_matches;
  logic walk_out_held;
  logic drop_only_stale;
  logic retire_legal;

  always_comb begin
    one_fresh_per_page = 1'b1;
    for (int i = 0; i < L2_MSHRS; i++) begin
      for (int j = i + 1; j < L2_MSHRS; j++) begin
        if (mshr_fresh[i] && mshr_fresh[j] && same_walk(mshr_key[i], mshr_key[j])) begin
          one_fresh_per_page = 1'b0;
        end
      end
    end

    joins_fresh_match = 1'b1;
    if (miss_valid && !epoch_bump_i) begin
      for (int m = 0; m < L2_MSHRS; m++) begin
        if (mshr_fresh[m] && same_walk(mshr_key[m], miss_key) && !miss_join) begin
          joins_fresh_match = 1'b0;
        end
      end
    end

    waiter_held_once    = 1'b1;
    waiter_page_matches = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      for (int e = 0; e < L1_MISSES; e++) begin
        int unsigned holders;
        holders = 0;
        for (int m = 0; m < L2_MSHRS; m++) begin
          if (mshr_valid[m] && mshr_wait[m][p][e]) begin
            holders++;
            if (!same_walk(mshr_key[m], waiter_key_q[p][e])) begin
              waiter_page_matches = 1'b0;
            end
          end
        end
        if (holders != (outstanding_q[p][e] ? 1 : 0)) begin
          waiter_held_once = 1'b0;
        end
      end
    end

    no_empty_mshr = 1'b1;
    for (int m = 0; m < L2_MSHRS; m++) begin
      if (mshr_valid[m] && (mshr_wait[m] == '0 || mshr_wide[m])) begin
        no_empty_mshr = 1'b0;
      end
    end

    fill_answers_own = !fill_valid
                       || (mshr_valid[fill_pick_i]
                           && fill_iwait == mshr_wait[fill_pick_i][0]
                           && fill_dwait == mshr_wait[fill_pick_i][1]);
    fill_answers_waiting = (answered & ~outstanding_q) == '0;

    walk_once    = !walk_valid || (!walked_q[walk.id] && !retired_q[walk.id]);
    walk_matches = !walk_valid
                   || (mshr_valid[walk.id] && mshr_key[walk.id].page == walk.vpn[1:0]
                       && walk.vpn[FULL_VPN_W-1:2] == '0
                       && ASID_W'(mshr_key[walk.id].asid) == walk.ctx.asid);
    // A walk out keeps its MSHR valid and issued, stale or not, until its
    // result is dropped or answered
    walk_out_held = 1'b1;
    for (int m = 0; m < L2_MSHRS; m++) begin
      if (walked_q[m] && !(mshr_valid[m] && u_mshr.issued_q[m])) begin
        walk_out_held = 1'b0;
      end
    end
    drop_only_stale = !drop_valid || mshr_stale[drop_pick_i] || u_mshr.scoped_q[drop_pick_i];

    retire_legal = !retire_valid
                   || (mshr_valid[retire_id] && mshr_stale[retire_id]
                       && !walked_q[retire_id] && !retired_q[retire_id]);
  end

  // ---------------------------------------------------------------------------
  // Window reference
  // ---------------------------------------------------------------------------
  // A walk out at a bump stays in that window until the hold falls, and
  // every action taken meanwhile applies to it. An ASID action makes its
  // result unusable. An ADDR action of its ASID makes unusable a result of
  // the smallest page size at which the range overlaps its page, or larger.
  // The stimulus pages differ in bits 13:12 only, so they share one 2 MiB
  // page and overlap at 4 KiB only inside the range. One MSHR, chosen in the
  // reset cycle, is followed.
  logic [2:0] watch_q;
  logic       ref_open_q;
  logic       ref_whole_q;
  logic       ref_cover_q;
  logic       ref_small_q;
  logic       s4_leaf_q;
  logic       s4_big_q;
  logic       s4_frag_q;
  logic [2:0] range_last;
  logic       in_context;
  logic       in_range;

  assign range_last = 3'(purge_page_i) + 3'(purge_count) - 3'd1;
  assign in_context = !purge_action.use_asid || mshr_key[watch_q].asid == purge_asid_i;
  assign in_range   = 3'(mshr_key[watch_q].page) >= 3'(purge_page_i)
                      && 3'(mshr_key[watch_q].page) <= range_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= watch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_open_q  <= 1'b0;
      ref_whole_q <= 1'b0;
      ref_cover_q <= 1'b0;
      ref_small_q <= 1'b0;
      s4_leaf_q   <= 1'b1;
      s4_big_q    <= 1'b0;
      s4_frag_q   <= 1'b0;
    end else begin
      s4_leaf_q <= s3_leaf_i;
      s4_big_q  <= s3_big_i;
      s4_frag_q <= s3_frag_i;
      if (!hold_i && !epoch_bump_i) begin
        ref_open_q <= 1'b0;
      end
      if (epoch_bump_i && walked_q[watch_q] && answer_due_q[watch_q]) begin
        ref_open_q <= 1'b1;
      end
      if (purge_offer_i && ref_open_q && hold_i) begin
        if (!purge_addr_i) begin
          ref_whole_q <= 1'b1;
        end else if (in_context) begin
          ref_cover_q <= 1'b1;
          if (in_range) begin
            ref_small_q <= 1'b1;
          end
        end
      end
      if ((drop_valid && drop_pick_i == watch_q) || (fill_valid && fill_pick_i == watch_q)) begin
        ref_open_q  <= 1'b0;
        ref_whole_q <= 1'b0;
        ref_cover_q <= 1'b0;
        ref_small_q <= 1'b0;
      end
    end
  end

  function automatic logic ref_unusable(input logic leaf, input logic big, input logic frag);
    return ref_open_q || ref_whole_q || (ref_cover_q && (!leaf || frag || big || ref_small_q));
  endfunction

  logic open_is_stale;
  logic marks_nested;
  logic reference_held;
  logic covered_dropped;
  logic covered_not_filled;

  // Marks of every MSHR: open within stale, stale within shut, all within valid
  always_comb begin
    open_is_stale = 1'b1;
    marks_nested  = 1'b1;
    for (int m = 0; m < L2_MSHRS; m++) begin
      if (mshr_valid[m] && u_mshr.open_q[m] && !mshr_stale[m]) begin
        open_is_stale = 1'b0;
      end
      if ((u_mshr.open_q[m] && !u_mshr.shut_q[m]) || (mshr_valid[m] && mshr_stale[m] && !u_mshr.shut_q[m])
          || (u_mshr.open_q[m] && !mshr_valid[m])) begin
        marks_nested = 1'b0;
      end
    end
  end

  // The unit's marks of the followed MSHR are at least those of the reference
  always_comb begin
    reference_held = 1'b1;
    if (ref_open_q && !(u_mshr.open_q[watch_q] && mshr_stale[watch_q])) begin
      reference_held = 1'b0;
    end
    if (ref_whole_q && !mshr_stale[watch_q]) begin
      reference_held = 1'b0;
    end
    if (ref_cover_q && !mshr_stale[watch_q]
        && !(u_mshr.scoped_q[watch_q]
             && u_mshr.scope_size_q[watch_q] <= (ref_small_q ? PG_4K : PG_2M))) begin
      reference_held = 1'b0;
    end
  end

  always_comb begin
    covered_dropped = !(drop_offer_i && drop_pick_i == watch_q && walked_q[watch_q]
                        && answer_due_q[watch_q] && ref_unusable(drop_leaf_i, drop_big_i, drop_frag_i))
                      || drop_stale;
    covered_not_filled = !(fill_valid && fill_pick_i == watch_q && walked_q[watch_q]
                           && ref_unusable(s4_leaf_q, s4_big_q, s4_frag_q))
                         || fill_stale;
  end

  // Epoch count, and the count a walk request carries: that of the cycle
  // before it shows, kept while it waits
  logic [EPOCH_W-1:0] bumps_q;
  logic [EPOCH_W-1:0] bumps_before_q;
  logic               walk_held_q;
  logic [EPOCH_W-1:0] walk_epoch_q;
  logic               epoch_counts;
  logic               walk_epoch_right;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bumps_q        <= '0;
      bumps_before_q <= '0;
      walk_held_q    <= 1'b0;
      walk_epoch_q   <= '0;
    end else begin
      bumps_q        <= bumps_q + EPOCH_W'(epoch_bump_i);
      bumps_before_q <= bumps_q;
      walk_held_q    <= walk_valid && !walk_ready_i;
      walk_epoch_q   <= walk.epoch;
    end
  end

  assign epoch_counts     = epoch == bumps_q;
  assign walk_epoch_right = !walk_valid
                            || walk.epoch == (walk_held_q ? walk_epoch_q : bumps_before_q);

  // Checked one cycle on, the answered MSHR is free and no other MSHR was
  // freed
  logic                fill_q;
  logic [2:0]          fill_id_q;
  logic [L2_MSHRS-1:0] valid_before_q;
  logic                freed_own;
  logic                freed_only_own;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q         <= 1'b0;
      fill_id_q      <= '0;
      valid_before_q <= '0;
    end else begin
      fill_q         <= fill_valid;
      fill_id_q      <= fill_pick_i;
      valid_before_q <= mshr_valid;
    end
  end

  always_comb begin
    freed_own      = !fill_q || !mshr_valid[fill_id_q];
    freed_only_own = 1'b1;
    for (int m = 0; m < L2_MSHRS; m++) begin
      if (valid_before_q[m] && !mshr_valid[m] && !(fill_q && fill_id_q == 3'(m))) begin
        freed_only_own = 1'b0;
      end
    end
  end

`ifdef FORMAL
  function automatic pt_wctx_t asid_only(input pt_wctx_t ctx);
    pt_wctx_t kept;
    kept      = '0;
    kept.asid = ASID_W'(ctx.asid[0]);
    return kept;
  endfunction

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    // Fields that every miss loads as zero start at zero too
    for (int m = 0; m < L2_MSHRS; m++) begin
      assume (!mshr_wide[m]);
      assume (u_mshr.mshr_q[m].ctx == asid_only(u_mshr.mshr_q[m].ctx));
    end
    if (rst_ni && started_q) begin
      assert (one_fresh_per_page);
      assert (joins_fresh_match);
      assert (waiter_held_once);
      assert (waiter_page_matches);
      assert (no_empty_mshr);
      assert (fill_answers_own);
      assert (fill_answers_waiting);
      assert (walk_once);
      assert (walk_matches);
      assert (walk_out_held);
      assert (drop_only_stale);
      assert (epoch_counts);
      assert (walk_epoch_right);
      assert (retire_legal);
      assert (freed_own);
      assert (freed_only_own);
      assert (open_is_stale);
      assert (marks_nested);
      assert (reference_held);
      assert (covered_dropped);
      assert (covered_not_filled);
    end
  end
`else
  `PT_ASSERT(mshr_one_fresh_per_page, one_fresh_per_page)
  `PT_ASSERT(mshr_joins_fresh_match, joins_fresh_match)
  `PT_ASSERT(mshr_waiter_held_once, waiter_held_once)
  `PT_ASSERT(mshr_waiter_page_matches, waiter_page_matches)
  `PT_ASSERT(mshr_no_empty, no_empty_mshr)
  `PT_ASSERT(mshr_fill_answers_own, fill_answers_own)
  `PT_ASSERT(mshr_fill_answers_waiting, fill_answers_waiting)
  `PT_ASSERT(mshr_walk_once, walk_once)
  `PT_ASSERT(mshr_walk_matches, walk_matches)
  `PT_ASSERT(mshr_walk_out_held, walk_out_held)
  `PT_ASSERT(mshr_drop_only_stale, drop_only_stale)
  `PT_ASSERT(mshr_epoch_counts, epoch_counts)
  `PT_ASSERT(mshr_walk_epoch_right, walk_epoch_right)
  `PT_ASSERT(mshr_retire_legal, retire_legal)
  `PT_ASSERT(mshr_freed_own, freed_own)
  `PT_ASSERT(mshr_freed_only_own, freed_only_own)
  `PT_ASSERT(mshr_open_is_stale, open_is_stale)
  `PT_ASSERT(mshr_marks_nested, marks_nested)
  `PT_ASSERT(mshr_reference_held, reference_held)
  `PT_ASSERT(mshr_covered_dropped, covered_dropped)
  `PT_ASSERT(mshr_covered_not_filled, covered_not_filled)

  // Sequence form of the retirement, an answered MSHR is free in the next
  // cycle
  mshr_answer_frees: assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid |=> !mshr_valid[$past(fill_pick_i)])
    else $error("[%m] answered MSHR still valid");
`endif
endmodule
