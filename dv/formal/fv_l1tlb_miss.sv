// =============================================================================
// fv_l1tlb_miss.sv : L1 miss entries, merge and miss requests
// =============================================================================

`include "pt_assert.svh"

module fv_l1tlb_miss
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       hold_i,
  input logic       epoch_bump_i,

  // Stage 2 request, drawn from 4 pages and two values of each context field
  input logic [1:0] key_page_i,
  input logic       key_virt_i,
  input logic       key_vs_bare_i,
  input logic       key_asid_i,
  input logic       key_vmid_i,
  input logic       key_s_root_i,
  input logic       key_g_root_i,
  input logic       key_must_walk_i,
  input logic [1:0] key_access_i,
  input logic       alloc_offer_i,
  input logic [2:0] alloc_tag_i,
  input logic       alloc_offset_i,

  // L2 answers, legal only for a miss request that is outstanding
  input logic       fill_offer_i,
  input logic [1:0] fill_pick_i,
  input logic       fill_retry_i,
  input logic       miss_ready_i,

  // Live registers of the hart, drawn like the stage 2 contexts
  input logic       live_asid_i,
  input logic       live_vmid_i,
  input logic       live_vs_bare_i,
  input logic       live_s_root_i,
  input logic       live_g_root_i
);
  // A live entry is asked for within this many cycles with ready high and
  // no hold, one turn of each entry through the miss request register
  localparam int unsigned SEND_BOUND = 2 * L1_MISSES + 2;

  typedef struct packed {
    logic [1:0] page;
    logic       virt;
    logic       vs_bare;
    logic       asid;
    logic       vmid;
    logic       s_root;
    logic       g_root;
    logic       must_walk;
    logic [1:0] access;
  } key_t;

  // ---------------------------------------------------------------------------
  // Legal stimulus
  // ---------------------------------------------------------------------------
  key_t                 key;
  logic                 vs_bare;
  logic                 vmid;
  logic                 g_root;
  pt_wctx_t             ctx;
  pt_miss_req_t         alloc_req;
  logic                 join_valid;
  logic [MISS_ID_W-1:0] join_id;
  logic                 free_valid;
  logic [MISS_ID_W-1:0] free_id;
  logic                 alloc_valid;
  logic [L1_MISSES-1:0] sent_q;
  logic                 fill_valid;

  // V=0 requests carry no VMID and no G-stage root
  assign vs_bare = key_virt_i && key_vs_bare_i;
  assign vmid    = key_virt_i && key_vmid_i;
  assign g_root  = key_virt_i && key_g_root_i;
  assign key     = '{page: key_page_i, virt: key_virt_i, vs_bare: vs_bare, asid: key_asid_i,
                     vmid: vmid, s_root: key_s_root_i, g_root: g_root,
                     must_walk: key_must_walk_i, access: key_access_i};
  assign ctx     = key_ctx(key);

  // Context of a key, as the stage 2 request carries it
  function automatic pt_wctx_t key_ctx(input key_t k);
    pt_wctx_t ctx;
    ctx        = '0;
    ctx.virt   = k.virt;
    ctx.s_mode = k.vs_bare ? MODE_BARE : MODE_SV39;
    ctx.asid   = ASID_W'(k.asid);
    ctx.vmid   = VMID_W'(k.vmid);
    ctx.s_root = PPN_W'(k.s_root);
    ctx.g_root = PPN_W'(k.g_root) << 2;
    return ctx;
  endfunction

  pt_hart_ctx_t live_csr;

  always_comb begin
    live_csr       = '0;
    live_csr.satp  = {SATP_SV39, ASID_W'(live_asid_i), 44'(live_s_root_i)};
    live_csr.vsatp = {live_vs_bare_i ? 4'd0 : SATP_SV39, ASID_W'(live_asid_i),
                      44'(live_s_root_i)};
    live_csr.hgatp = {4'd0, 2'd0, 14'(live_vmid_i), 44'(live_g_root_i) << 2};
  end

  always_comb begin
    alloc_req            = '0;
    alloc_req.id         = free_id;
    alloc_req.vpn        = FULL_VPN_W'(key_page_i);
    alloc_req.access     = pt_access_e'(key_access_i);
    alloc_req.must_walk  = key_must_walk_i;
    alloc_req.ctx        = ctx;
  end

  assign alloc_valid = alloc_offer_i && !join_valid && free_valid;
  assign fill_valid  = fill_offer_i && sent_q[fill_pick_i];

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic                 fill_stale;
  logic                 fill_lost;
  pt_miss_req_t         fill_req;
  logic [TAG_W-1:0]     fill_tag;
  logic [11:0]          fill_offset;
  logic                 busy;
  logic [L1_MISSES-1:0] entry_busy;
  logic                 starving;
  logic                 miss_valid;
  pt_miss_req_t         miss;

  pt_l1tlb_miss u_miss (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .live_csr_i      (live_csr),
    .key_vpn_i       (FULL_VPN_W'(key_page_i)),
    .key_ctx_i       (ctx),
    .key_must_walk_i (key_must_walk_i),
    .key_access_i    (pt_access_e'(key_access_i)),
    .join_valid_o    (join_valid),
    .join_id_o       (join_id),
    .free_valid_o    (free_valid),
    .free_id_o       (free_id),
    .alloc_valid_i   (alloc_valid),
    .alloc_req_i     (alloc_req),
    .alloc_tag_i     (alloc_tag_i),
    .alloc_offset_i  (12'(alloc_offset_i)),
    .fill_valid_i    (fill_valid),
    .fill_id_i       (fill_pick_i),
    .fill_retry_i    (fill_retry_i),
    .fill_stale_o    (fill_stale),
    .fill_lost_o     (fill_lost),
    .fill_req_o      (fill_req),
    .fill_tag_o      (fill_tag),
    .fill_offset_o   (fill_offset),
    .hold_i          (hold_i),
    .epoch_bump_i    (epoch_bump_i),
    .busy_o          (busy),
    .entry_busy_o    (entry_busy),
    .starving_o      (starving),
    .miss_valid_o    (miss_valid),
    .miss_ready_i    (miss_ready_i),
    .miss_o          (miss)
  );

  // ---------------------------------------------------------------------------
  // Reference entries
  // ---------------------------------------------------------------------------
  logic [L1_MISSES-1:0]             live_q;
  logic [L1_MISSES-1:0]             stale_q;
  logic [L1_MISSES-1:0]             may_stale_q;
  logic [L1_MISSES-1:0]             lost_q;
  key_t [L1_MISSES-1:0]             key_q;
  logic [L1_MISSES-1:0][TAG_W-1:0]  tag_q;
  logic [L1_MISSES-1:0]             offset_q;
  logic [L1_MISSES-1:0][4:0]        wait_q;
  logic                             sent_now;
  logic                             freed;

  assign sent_now = miss_valid && miss_ready_i;
  assign freed    = fill_valid && !fill_retry_i && !fill_stale;

  function automatic key_t req_key(input pt_miss_req_t req);
    return '{page: req.vpn[1:0], virt: req.ctx.virt,
             vs_bare: req.ctx.virt && req.ctx.s_mode == MODE_BARE, asid: req.ctx.asid[0],
             vmid: req.ctx.vmid[0], s_root: req.ctx.s_root[0], g_root: req.ctx.g_root[2],
             must_walk: req.must_walk, access: req.access};
  endfunction

  function automatic logic same_entry(input key_t a, input key_t b);
    return a.page == b.page && a.virt == b.virt && a.vs_bare == b.vs_bare && a.asid == b.asid
           && a.vmid == b.vmid && a.s_root == b.s_root && a.g_root == b.g_root
           && a.must_walk == b.must_walk
           && (!a.must_walk || a.access == b.access);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      sent_q   <= '0;
      stale_q  <= '0;
      may_stale_q <= '0;
      lost_q   <= '0;
      key_q    <= '0;
      tag_q    <= '0;
      offset_q <= '0;
      wait_q   <= '0;
    end else begin
      for (int m = 0; m < L1_MISSES; m++) begin
        // Cycles waiting to be asked for, counted only when the request
        // register can move
        if (live_q[m] && !sent_q[m] && miss_ready_i && !hold_i) begin
          wait_q[m] <= wait_q[m] + 1'b1;
        end
        // A request taken by the L2 before the bump must be answered as
        // stale. One still in the request register may be.
        if (epoch_bump_i && sent_q[m]) begin
          stale_q[m] <= 1'b1;
        end
        if (epoch_bump_i && live_q[m]) begin
          may_stale_q[m] <= 1'b1;
        end
        // An entry whose context is not the live one is marked for good
        if (live_q[m] && !pt_ctx_live(key_ctx(key_q[m]), live_csr)) begin
          lost_q[m] <= 1'b1;
        end
      end

      if (sent_now) begin
        sent_q[miss.id] <= 1'b1;
        wait_q[miss.id] <= '0;
      end
      if (fill_valid) begin
        sent_q[fill_pick_i]   <= 1'b0;
        stale_q[fill_pick_i]  <= 1'b0;
        may_stale_q[fill_pick_i] <= 1'b0;
        wait_q[fill_pick_i]   <= '0;
      end
      if (freed) begin
        live_q[fill_pick_i] <= 1'b0;
      end
      if (alloc_valid) begin
        live_q[free_id]   <= 1'b1;
        lost_q[free_id]   <= 1'b0;
        key_q[free_id]    <= key;
        tag_q[free_id]    <= alloc_tag_i;
        offset_q[free_id] <= alloc_offset_i;
        wait_q[free_id]   <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic one_entry_per_page;
  logic join_finds_entry;
  logic free_is_free;
  logic busy_matches;
  logic fill_returns_entry;
  logic fill_stale_matches;
  logic miss_once;
  logic miss_matches;
  logic miss_sent_in_time;
  logic fill_lost_matches;
  logic entry_holds_request;

  // One live entry per page among the entries whose context is still live;
  // a request never joins a marked entry
  always_comb begin
    one_entry_per_page = 1'b1;
    for (int i = 0; i < L1_MISSES; i++) begin
      for (int j = i + 1; j < L1_MISSES; j++) begin
        if (live_q[i] && live_q[j] && !lost_q[i] && !lost_q[j]
            && same_entry(key_q[i], key_q[j])) begin
          one_entry_per_page = 1'b0;
        end
      end
    end

    join_finds_entry = 1'b1;
    begin
      logic any_match;
      any_match = 1'b0;
      for (int m = 0; m < L1_MISSES; m++) begin
        if (live_q[m] && !lost_q[m] && same_entry(key_q[m], key)) begin
          any_match = 1'b1;
          if (!join_valid || join_id != MISS_ID_W'(m)) begin
            join_finds_entry = 1'b0;
          end
        end
      end
      if (!any_match && join_valid) begin
        join_finds_entry = 1'b0;
      end
    end

    free_is_free = (free_valid == (live_q != '1)) && (!free_valid || !live_q[free_id]);
    busy_matches = entry_busy == live_q && busy == (live_q != '0);

    fill_returns_entry = !fill_valid
                         || (live_q[fill_pick_i] && fill_tag == tag_q[fill_pick_i]
                             && fill_offset == 12'(offset_q[fill_pick_i])
                             && same_entry(req_key(fill_req), key_q[fill_pick_i]));
    fill_stale_matches = !fill_valid
                         || ((!(stale_q[fill_pick_i] || epoch_bump_i) || fill_stale)
                             && (!fill_stale || may_stale_q[fill_pick_i] || epoch_bump_i));

    fill_lost_matches = !fill_valid || fill_lost == lost_q[fill_pick_i];

    // Every live entry holds the whole request it was allocated with, and
    // its context mark is the reference one
    entry_holds_request = 1'b1;
    for (int m = 0; m < L1_MISSES; m++) begin
      pt_miss_req_t held;
      held           = '0;
      held.id        = MISS_ID_W'(m);
      held.vpn       = FULL_VPN_W'(key_q[m].page);
      held.access    = pt_access_e'(key_q[m].access);
      held.must_walk = key_q[m].must_walk;
      held.ctx       = key_ctx(key_q[m]);
      if (live_q[m] && (u_miss.req_q[m] != held || u_miss.lost_q[m] != lost_q[m])) begin
        entry_holds_request = 1'b0;
      end
    end

    miss_once    = !miss_valid || (live_q[miss.id] && !sent_q[miss.id]);
    miss_matches = !miss_valid || same_entry(req_key(miss), key_q[miss.id]);

    miss_sent_in_time = 1'b1;
    for (int m = 0; m < L1_MISSES; m++) begin
      if (wait_q[m] > 5'(SEND_BOUND)) begin
        miss_sent_in_time = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && started_q) begin
      assert (one_entry_per_page);
      assert (join_finds_entry);
      assert (free_is_free);
      assert (busy_matches);
      assert (fill_returns_entry);
      assert (fill_stale_matches);
      assert (miss_once);
      assert (miss_matches);
      assert (miss_sent_in_time);
      assert (fill_lost_matches);
      assert (entry_holds_request);
    end
  end
`else
  `PT_ASSERT(miss_one_entry_per_page, one_entry_per_page)
  `PT_ASSERT(miss_join_finds_entry, join_finds_entry)
  `PT_ASSERT(miss_free_is_free, free_is_free)
  `PT_ASSERT(miss_busy_matches, busy_matches)
  `PT_ASSERT(miss_fill_returns_entry, fill_returns_entry)
  `PT_ASSERT(miss_fill_stale_matches, fill_stale_matches)
  `PT_ASSERT(miss_asked_once, miss_once)
  `PT_ASSERT(miss_request_matches, miss_matches)
  `PT_ASSERT(miss_asked_in_time, miss_sent_in_time)
  `PT_ASSERT(miss_fill_lost_matches, fill_lost_matches)
  `PT_ASSERT(miss_entry_holds_request, entry_holds_request)

  // Sequence form of the send bound, for stimulus that keeps ready high and
  // hold low
  for (genvar m = 0; m < L1_MISSES; m++) begin : g_sent
    miss_asked: assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q[m] && !sent_q[m] && miss_ready_i && !hold_i
      |-> ##[0:SEND_BOUND] (sent_q[m] || !live_q[m] || !miss_ready_i || hold_i))
      else $error("[%m] miss entry %0d not asked for", m);
  end
`endif
endmodule
