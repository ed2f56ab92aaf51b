// =============================================================================
// pt_walker.sv : shared page-table walker, eight walks in flight
// =============================================================================

`include "pt_assert.svh"

module pt_walker
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_walker_pkg::*;
#(
    parameter int unsigned NUM_HARTS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk requests, one port per hart
    input  logic         [NUM_HARTS-1:0]              walk_valid_i,
    output logic         [NUM_HARTS-1:0]              walk_ready_o,
    input  pt_walk_req_t [NUM_HARTS-1:0]              walk_i,
    input  logic         [NUM_HARTS-1:0][EPOCH_W-1:0] walk_epoch_i,
    output logic         [NUM_HARTS-1:0]              walk_stale_o,

    // Walk results, one hart per cycle, sent against credits
    output logic     [NUM_HARTS-1:0] walk_rsp_valid_o,
    output pt_fill_t                 walk_rsp_o,
    input  logic     [NUM_HARTS-1:0] walk_rsp_credit_i,

    // Memory
    output logic             mem_valid_o,
    input  logic             mem_ready_i,
    output pt_walk_mem_req_t mem_o,
    input  logic             mem_rsp_valid_i,
    input  pt_walk_mem_rsp_t mem_rsp_i,

    // Purge port, on the dispatch bus
    input  logic                        purge_valid_i,
    output logic                        purge_ready_o,
    // The walker needs the action, its dseq and the last mark only
    // verilator lint_off UNUSEDSIGNAL
    input  pt_sd_disp_t                 purge_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [NUM_HARTS-1:0] purge_targets_i,
    output logic        [   DSEQ_W-1:0] purge_done_dseq_o,

    // Walk-cache partitions
    input pt_part_cfg_t part_i,

    // Live context of every hart, registered at the top
    input pt_hart_ctx_t [NUM_HARTS-1:0] hart_csr_i,

    // Restarted walks, for the event counters
    output logic restart_event_o
);

  localparam int unsigned HART_W = NUM_HARTS > 1 ? $clog2(NUM_HARTS) : 1;
  localparam int unsigned NSLOT = WALK_SLOTS;

  // ===========================================================================
  // Slot state
  // ===========================================================================
  pt_wslot_t    [    NSLOT-1:0] slot_q;
  pt_fill_t     [    NSLOT-1:0] result_q;
  logic         [   HART_W-1:0] hart_q       [NSLOT];
  logic         [NUM_HARTS-1:0] hart_pick_q  [NSLOT];
  logic         [    NSLOT-1:0] busy_q;
  logic         [    NSLOT-1:0] pass_q;
  logic         [    NSLOT-1:0] mem_pend_q;
  logic         [    NSLOT-1:0] mem_out_q;
  logic         [    NSLOT-1:0] pipe_q;
  logic         [    NSLOT-1:0] done_q;
  logic         [    NSLOT-1:0] ended_q;
  logic         [    NSLOT-1:0] fill_right_q;
  logic         [    NSLOT-1:0] ctx_live_q;
  logic         [    NSLOT-1:0] lead_q;
  logic         [    NSLOT-1:0] answered_q;

  // ===========================================================================
  // Skid buffers, one per hart
  // ===========================================================================
  logic                         purge_fire;
  logic         [NUM_HARTS-1:0] head_valid;
  pt_walk_req_t [NUM_HARTS-1:0] head_req;
  logic         [NUM_HARTS-1:0] head_stale;
  logic         [NUM_HARTS-1:0] epoch_moved;
  logic         [NUM_HARTS-1:0] head_fill_right;
  logic         [NUM_HARTS-1:0] head_pop;

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_skid
    pt_walk_skid u_skid (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .valid_i          (walk_valid_i[h]),
        .ready_o          (walk_ready_o[h]),
        .req_i            (walk_i[h]),
        .epoch_i          (walk_epoch_i[h]),
        .purge_i          (purge_fire),
        .head_valid_o     (head_valid[h]),
        .head_o           (head_req[h]),
        .head_stale_o     (head_stale[h]),
        .epoch_moved_o    (epoch_moved[h]),
        .head_fill_right_o(head_fill_right[h]),
        .pop_i            (head_pop[h])
    );
  end

  // ===========================================================================
  // Acceptance: one walk per cycle, round-robin over the harts
  // ===========================================================================
  logic         [NUM_HARTS-1:0] walk_cand;
  logic         [NUM_HARTS-1:0] accept_grant;
  logic         [   HART_W-1:0] accept_hart;
  logic                         free_any;
  logic         [SLOT_ID_W-1:0] free_slot;
  logic         [    NSLOT-1:0] free_pick;
  logic                         accept_cancel;
  logic                         accept;
  pt_walk_req_t                 accept_req;
  logic         [NUM_HARTS-1:0] stale_grant;

  // A stale request never takes a slot, it leaves by the result path. The
  // arbiter sees the registered stale marks only, and a grant to a hart whose
  // epoch moves in this cycle is cancelled instead, which keeps the epoch
  // input off the request select.
  assign walk_cand = head_valid & ~head_stale;

  pt_rr_pick #(
      .N(NUM_HARTS)
  ) u_accept_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (walk_cand),
      .advance_i(accept),
      .grant_o  (accept_grant)
  );

  always_comb begin
    accept_hart = '0;
    accept_req  = '0;
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      accept_hart |= accept_grant[h] ? HART_W'(h) : '0;
      accept_req  |= accept_grant[h] ? head_req[h] : '0;
    end
    accept_req.ctx.virt = HYP && accept_req.ctx.virt;
  end

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int i = NSLOT - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        free_any  = 1'b1;
        free_slot = SLOT_ID_W'(i);
      end
    end
  end

  assign free_pick = ~busy_q & (busy_q + 1'b1);

  assign accept_cancel = (accept_grant & epoch_moved) != '0;
  assign accept        = free_any && walk_cand != '0 && !accept_cancel;
  assign head_pop      = (accept ? accept_grant : '0) | stale_grant;

  // ===========================================================================
  // Purge port
  // ===========================================================================
  logic                 done_wait_q;
  logic [   DSEQ_W-1:0] done_dseq_q;
  logic [   DSEQ_W-1:0] done_out_q;
  logic [    NSLOT-1:0] targeted;
  logic                 purge_ends;
  logic                 mem_lock_q;
  logic [SLOT_ID_W-1:0] mem_lock_slot_q;

  assign purge_ready_o     = !done_wait_q;
  assign purge_fire        = purge_valid_i && purge_ready_o;
  assign purge_done_dseq_o = done_out_q;

  always_comb begin
    for (int unsigned s = 0; s < NSLOT; s++) begin
      targeted[s] = (purge_targets_i & hart_pick_q[s]) != '0;
    end
  end

  // An ADDR action removes no walk-cache entry, so a walk it meets goes on.
  // Its slice drops the result if the action covers the result's page.
  assign purge_ends = purge_fire && purge_i.action.kind != SD_ADDR;

  // A request already shown to memory cannot be withdrawn, so the done
  // number waits until a held request of an ended walk has been taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wait_q <= 1'b0;
      done_dseq_q <= '0;
      done_out_q  <= '0;
    end else begin
      if (done_wait_q && !(mem_lock_q && ended_q[mem_lock_slot_q])) begin
        done_wait_q <= 1'b0;
        done_out_q  <= done_dseq_q;
      end
      if (purge_fire && purge_i.last) begin
        done_wait_q <= 1'b1;
        done_dseq_q <= purge_i.dseq;
      end
    end
  end

  // ===========================================================================
  // Context changes
  // ===========================================================================
  // Any change of a hart's address translation registers withdraws the fill
  // right of that hart's walks, because a walk keeps the context it was asked
  // with. A walk taken for a context that is already gone loses the right in
  // the cycle after its acceptance, before it can reach S2. The fields are
  // compared raw, so a change that leaves the decoded context alone also
  // withdraws the right, which costs walk-cache fills only.
  localparam int unsigned CSR_KEY_W = 3 * XLEN;

  // The access flags take no part
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [CSR_KEY_W-1:0] csr_key(input pt_hart_ctx_t csr);
    return {csr.satp, HYP ? csr.vsatp : '0, HYP ? csr.hgatp : '0};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [NUM_HARTS-1:0][CSR_KEY_W-1:0] csr_prev_q;
  logic [NUM_HARTS-1:0]                csr_changed;
  logic                                check_valid_q;
  logic [SLOT_ID_W-1:0]                check_slot_q;
  logic [    NSLOT-1:0]                check_pick_q;
  pt_wctx_t                            check_ctx_q;
  pt_hart_ctx_t                        check_csr_q;
  pt_hart_ctx_t                        accept_csr;
  logic                                check_lost;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      csr_changed[h] = csr_key(hart_csr_i[h]) != csr_prev_q[h];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_prev_q    <= '0;
      check_valid_q <= 1'b0;
      check_slot_q  <= '0;
      check_pick_q  <= '0;
      check_ctx_q   <= '0;
      check_csr_q   <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HARTS; h++) begin
        csr_prev_q[h] <= csr_key(hart_csr_i[h]);
      end
      check_valid_q <= accept;
      if (accept) begin
        check_slot_q <= free_slot;
        check_pick_q <= free_pick;
        check_ctx_q  <= accept_req.ctx;
        check_csr_q  <= accept_csr;
      end
    end
  end

  // The walk is checked against the registers of its acceptance cycle. A
  // change in the cycle after is caught by the context change above.
  always_comb begin
    accept_csr = '0;
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      accept_csr |= accept_grant[h] ? hart_csr_i[h] : '0;
    end
  end

  assign check_lost = check_valid_q && !pt_ctx_live(check_ctx_q, check_csr_q);

  // ===========================================================================
  // Walk join
  // ===========================================================================
  // A new walk is compared in the cycle after its acceptance with every busy
  // slot. It reads its own request back from its slot and its context from
  // the check register, so that the compare loads neither the acceptance
  // select nor the S1 key. Its first S2 joins a matching slot that has become
  // a lead walk by then. A waiting walk can reach its first S2 much later, so
  // a slot's column is cleared while the slot is free, which it is for at
  // least one cycle before it takes another walk.
  // The id and epoch take no part
  // verilator lint_off UNUSEDSIGNAL
  pt_walk_req_t                        check_req;
  // verilator lint_on UNUSEDSIGNAL
  logic [    NSLOT-1:0]                join_match;
  logic [    NSLOT-1:0]                join_cand_q [NSLOT];
  logic [    NSLOT-1:0]                join_row;
  logic [    NSLOT-1:0]                join_target;
  logic [    NSLOT-1:0]                join_pick;
  logic [NUM_HARTS-1:0]                s2_hart_pick;
  logic                                s2_join;

  // Join records, one per hart
  logic [NUM_HARTS-1:0]                join_valid_q;
  logic [NUM_HARTS-1:0][    NSLOT-1:0] join_pick_q;
  logic [NUM_HARTS-1:0][MSHR_ID_W-1:0] join_id_q;
  logic [NUM_HARTS-1:0]                join_retry_q;
  logic [NUM_HARTS-1:0]                join_grant;
  logic [    NSLOT-1:0]                join_pending;
  logic [    NSLOT-1:0]                join_shared;
  logic [    NSLOT-1:0]                join_sent;

  // The NATIVE build walks without the G-stage fields, so it leaves them out
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic same_walk(input pt_walk_req_t a, input pt_walk_req_t b);
    logic same_stage;
    logic same_guest;
    same_stage = a.vpn == b.vpn && a.access == b.access && a.priv_u == b.priv_u
        && a.hlvx == b.hlvx && a.ctx.virt == b.ctx.virt && a.ctx.s_mode == b.ctx.s_mode
        && a.ctx.asid == b.ctx.asid && a.ctx.s_root == b.ctx.s_root && a.ctx.sum == b.ctx.sum
        && a.ctx.mxr == b.ctx.mxr && a.ctx.adue == b.ctx.adue;
    same_guest = a.ctx.g_mode == b.ctx.g_mode && a.ctx.vmid == b.ctx.vmid
        && a.ctx.g_root == b.ctx.g_root && a.ctx.g_mxr == b.ctx.g_mxr
        && a.ctx.g_adue == b.ctx.g_adue;
    return same_stage && (!HYP || same_guest);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    check_req = '0;
    for (int unsigned s = 0; s < NSLOT; s++) begin
      check_req |= check_pick_q[s] ? slot_q[s].req : '0;
    end
    check_req.ctx = check_ctx_q;
    for (int unsigned s = 0; s < NSLOT; s++) begin
      join_match[s] = busy_q[s] && !check_pick_q[s] && same_walk(slot_q[s].req, check_req);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < NSLOT; r++) begin
        join_cand_q[r] <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < NSLOT; r++) begin
        join_cand_q[r] <= (check_valid_q && check_pick_q[r] ? join_match : join_cand_q[r])
            & busy_q;
      end
    end
  end

  // Records on each slot
  always_comb begin
    for (int unsigned s = 0; s < NSLOT; s++) begin
      logic seen;
      seen            = 1'b0;
      join_shared[s]  = 1'b0;
      for (int unsigned h = 0; h < NUM_HARTS; h++) begin
        join_shared[s] |= seen && join_valid_q[h] && join_pick_q[h][s];
        seen           |= join_valid_q[h] && join_pick_q[h][s];
      end
      join_pending[s] = seen;
    end
  end

  // ===========================================================================
  // Step pipeline: S1 check and compare, S2 decide and write back
  // ===========================================================================
  logic                         s1_valid_q;
  logic         [SLOT_ID_W-1:0] s1_slot_q;
  logic         [    NSLOT-1:0] s1_pick_q;
  logic         [    NSLOT-1:0] s1_key_pick_q;
  logic                         s1_rsp_q;
  logic         [     XLEN-1:0] s1_data_q;
  logic                         s1_err_q;
  pt_wslot_t                    s1_state;
  // The walk-cache key takes a few fields only
  // verilator lint_off UNUSEDSIGNAL
  pt_wslot_t                    s1_key_state;
  // verilator lint_on UNUSEDSIGNAL
  pt_wchk_t                     s1_chk;

  logic                         s2_valid_q;
  logic         [SLOT_ID_W-1:0] s2_slot_q;
  logic         [    NSLOT-1:0] s2_pick_q;
  logic         [     XLEN-1:0] s2_data_q;
  pt_wchk_t                     s2_chk_q;
  pt_wslot_t                    s2_state;

  pt_wslot_t                    step_slot;
  logic                         step_issue;
  logic                         step_pass;
  logic                         step_done;
  logic                         step_restart;
  pt_fill_t                     step_result;
  logic                         step_fill_vs;
  logic                         step_fill_g;
  logic                         step_fill_nest;
  pt_pwc_fill_t                 step_fill;
  logic                         s2_live;
  logic                         fill_ok;

  logic         [    NSLOT-1:0] pass_cand;
  logic         [    NSLOT-1:0] pass_grant;
  logic         [SLOT_ID_W-1:0] pass_slot;
  logic                         loop_take;
  logic                         pass_take;
  logic                         s1_load;
  logic         [SLOT_ID_W-1:0] s1_load_slot;
  logic         [    NSLOT-1:0] s1_load_pick;

  // ---------------------------------------------------------------------------
  // S1 entry: a memory answer, else the walk that S2 sends round again, else
  // a waiting pass
  // ---------------------------------------------------------------------------
  // A new walk waits as a pass from the cycle after its acceptance, in which
  // the walk caches form its root-tag bits, so its first S1 is two cycles
  // after acceptance at the earliest.
  assign pass_cand = pass_q & ~ended_q & ~pipe_q;
  assign s2_live = s2_valid_q && !ended_q[s2_slot_q];
  assign loop_take = !mem_rsp_valid_i && s2_live && step_pass && !(HYP && s2_join);
  assign pass_take = !mem_rsp_valid_i && !loop_take && pass_cand != '0;
  assign s1_load = mem_rsp_valid_i || loop_take || pass_take;

  // The slot is also kept one-hot, so that S1 and S2 read the slot state
  // through an AND-OR rather than behind a decoder
  always_comb begin
    if (mem_rsp_valid_i) begin
      s1_load_slot = mem_rsp_i.slot;
      s1_load_pick = NSLOT'(1) << mem_rsp_i.slot;
    end else if (loop_take) begin
      s1_load_slot = s2_slot_q;
      s1_load_pick = s2_pick_q;
    end else begin
      s1_load_slot = pass_slot;
      s1_load_pick = pass_grant;
    end
  end

  pt_rr_arb #(
      .N(NSLOT)
  ) u_pass_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (pass_cand),
      .advance_i    (pass_take),
      .grant_o      (pass_grant),
      .grant_index_o(pass_slot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_slot_q     <= '0;
      s1_pick_q     <= '0;
      s1_key_pick_q <= '0;
      s1_rsp_q      <= 1'b0;
    end else begin
      s1_valid_q <= s1_load;
      if (s1_load) begin
        s1_slot_q     <= s1_load_slot;
        s1_pick_q     <= s1_load_pick;
        s1_key_pick_q <= s1_load_pick;
        s1_rsp_q      <= mem_rsp_valid_i;
      end
    end
  end

  // The read data is used only when S1 holds a memory answer, which always
  // takes S1, so it loads in every cycle and stays off the late acceptance
  // that drives s1_load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_data_q <= '0;
      s1_err_q  <= 1'b0;
    end else begin
      s1_data_q <= mem_rsp_i.data;
      s1_err_q  <= mem_rsp_i.err;
    end
  end

  // ---------------------------------------------------------------------------
  // S1: PTE check and walk-cache compare
  // ---------------------------------------------------------------------------
  logic              s1_from_pte;
  logic [ PPN_W-1:0] s1_pte_ppn;
  // Only the guest-address bits are looked up
  // verilator lint_off UNUSEDSIGNAL
  logic [ PPN_W-1:0] s1_pte_gppn;
  // verilator lint_on UNUSEDSIGNAL
  logic [GPPN_W-1:0] key_gppn;

  // The walk-cache key is read through its own copy of the slot select, so
  // that the select registers of the PTE check do not load the key path
  always_comb begin
    s1_state     = '0;
    s1_key_state = '0;
    s2_state     = '0;
    for (int unsigned s = 0; s < NSLOT; s++) begin
      s1_state     |= s1_pick_q[s] ? slot_q[s] : '0;
      s1_key_state |= s1_key_pick_q[s] ? slot_q[s] : '0;
      s2_state     |= s2_pick_q[s] ? slot_q[s] : '0;
    end
  end

  // A first-stage PTE of a guest walk looks up the G-stage cache with the
  // guest address it leads to: the leaf's page or the next table
  assign s1_from_pte = HYP && s1_key_state.phase == PH_VS_PTE && s1_key_state.req.ctx.virt;
  assign s1_pte_ppn = s1_data_q[PTE_PPN+:PPN_W];
  assign s1_pte_gppn = s1_data_q[PTE_R] || s1_data_q[PTE_X] ? pt_leaf_gppn(
      s1_pte_ppn, s1_key_state.req.vpn[PPN_W-1:0], s1_key_state.vs_level
  ) : s1_pte_ppn;
  assign key_gppn = s1_from_pte ? GPPN_W'(s1_pte_gppn) : s1_key_state.g_gpa[12+:GPPN_W];

  pt_walker_check u_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .slot_i(s1_state),
      .rsp_i (s1_rsp_q),
      .data_i(s1_data_q),
      .err_i (s1_err_q),
      .chk_o (s1_chk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_slot_q  <= '0;
      s2_pick_q  <= '0;
      s2_data_q  <= '0;
      s2_chk_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_slot_q <= s1_slot_q;
        s2_pick_q <= s1_pick_q;
        s2_data_q <= s1_data_q;
        s2_chk_q  <= s1_chk;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk caches
  // ---------------------------------------------------------------------------
  logic              vs_hit;
  logic [ LVL_W-1:0] vs_level;
  logic              vs_glb;
  logic [ PPN_W-1:0] vs_ppn;
  logic [LEVELS-1:0] vs_level_hit;
  logic              g_hit;
  logic [ LVL_W-1:0] g_level;
  logic [ PPN_W-1:0] g_ppn;
  logic [LEVELS-1:0] g_level_hit;
  logic              nest_hit;
  logic [ LVL_W-1:0] nest_level;
  logic              nest_glb;
  logic [ PPN_W-1:0] nest_gppn;
  logic [ PPN_W-1:0] nest_hppn;
  logic [LEVELS-1:0] nest_level_hit;

  // Context of each slot's walk, for the root tags
  pt_wctx_t [NSLOT-1:0] slot_ctx;

  always_comb begin
    for (int unsigned s = 0; s < NSLOT; s++) begin
      slot_ctx[s] = slot_q[s].req.ctx;
    end
  end

  pt_pwc u_pwc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_i        (s1_valid_q),
      .key_ctx_i       (s1_key_state.req.ctx),
      .key_vpn_i       (s1_key_state.req.vpn[VPN_W-1:0]),
      .key_gppn_i      (key_gppn),
      .key_pick_i      (s1_key_pick_q),
      .slot_ctx_i      (slot_ctx),
      .new_pick_i      (check_valid_q ? check_pick_q : '0),
      .new_ctx_i       (check_ctx_q),
      .vs_hit_o        (vs_hit),
      .vs_level_o      (vs_level),
      .vs_glb_o        (vs_glb),
      .vs_ppn_o        (vs_ppn),
      .vs_level_hit_o  (vs_level_hit),
      .g_hit_o         (g_hit),
      .g_level_o       (g_level),
      .g_ppn_o         (g_ppn),
      .g_level_hit_o   (g_level_hit),
      .nest_hit_o      (nest_hit),
      .nest_level_o    (nest_level),
      .nest_glb_o      (nest_glb),
      .nest_gppn_o     (nest_gppn),
      .nest_hppn_o     (nest_hppn),
      .nest_level_hit_o(nest_level_hit),
      .fill_vs_i       (fill_ok && step_fill_vs),
      .fill_g_i        (fill_ok && step_fill_g),
      .fill_nest_i     (fill_ok && step_fill_nest),
      .fill_i          (step_fill),
      .purge_valid_i   (purge_fire),
      .purge_i         (purge_i.action),
      .part_i          (part_i)
  );

  // ---------------------------------------------------------------------------
  // S2: next action
  // ---------------------------------------------------------------------------
  // A walk whose context is no longer live reads no walk-cache entry either,
  // because entries of the new tables can carry the reused ASID or VMID and
  // the walk must still give its own translation.
  logic              s2_cached;
  logic              s2_vs_hit;
  logic [LEVELS-1:0] s2_vs_level_hit;
  logic              s2_g_hit;
  logic [LEVELS-1:0] s2_g_level_hit;
  logic              s2_nest_hit;
  logic [LEVELS-1:0] s2_nest_level_hit;

  assign s2_cached         = ctx_live_q[s2_slot_q];
  assign s2_vs_hit         = vs_hit && s2_cached;
  assign s2_vs_level_hit   = s2_cached ? vs_level_hit : '0;
  assign s2_g_hit          = g_hit && s2_cached;
  assign s2_g_level_hit    = s2_cached ? g_level_hit : '0;
  assign s2_nest_hit       = nest_hit && s2_cached;
  assign s2_nest_level_hit = s2_cached ? nest_level_hit : '0;

  pt_walker_step u_step (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slot_i          (s2_state),
      .data_i          (s2_data_q),
      .chk_i           (s2_chk_q),
      .vs_hit_i        (s2_vs_hit),
      .vs_level_i      (vs_level),
      .vs_glb_i        (vs_glb),
      .vs_ppn_i        (vs_ppn),
      .vs_level_hit_i  (s2_vs_level_hit),
      .g_hit_i         (s2_g_hit),
      .g_level_i       (g_level),
      .g_ppn_i         (g_ppn),
      .g_level_hit_i   (s2_g_level_hit),
      .nest_hit_i      (s2_nest_hit),
      .nest_level_i    (nest_level),
      .nest_glb_i      (nest_glb),
      .nest_gppn_i     (nest_gppn),
      .nest_hppn_i     (nest_hppn),
      .nest_level_hit_i(s2_nest_level_hit),
      .slot_o          (step_slot),
      .issue_o         (step_issue),
      .pass_o          (step_pass),
      .done_o          (step_done),
      .restart_o       (step_restart),
      .result_o        (step_result),
      .fill_vs_o       (step_fill_vs),
      .fill_g_o        (step_fill_g),
      .fill_nest_o     (step_fill_nest),
      .fill_o          (step_fill)
  );

  // A walk that a purge has met may not fill, and no fill lands with a purge
  assign fill_ok = s2_live && fill_right_q[s2_slot_q] && !purge_fire && !s2_join;

  // ---------------------------------------------------------------------------
  // S2 join decision, at the first S2 of a walk
  // ---------------------------------------------------------------------------
  // Only a lead walk is a target, so two new walks never join each other. A
  // purge in this cycle stops the join, which keeps the record's retry mark
  // off the purge path.
  always_comb begin
    join_row     = '0;
    s2_hart_pick = '0;
    for (int unsigned s = 0; s < NSLOT; s++) begin
      join_row     |= s2_pick_q[s] ? join_cand_q[s] : '0;
      s2_hart_pick |= s2_pick_q[s] ? hart_pick_q[s] : '0;
    end
  end

  assign join_target = join_row & busy_q & lead_q & ~ended_q & ~done_q & fill_right_q;
  assign join_pick   = join_target & ~(join_target - 1'b1);
  assign s2_join     = s2_live && (s2_pick_q & lead_q) == '0 && join_target != '0
      && (join_valid_q & s2_hart_pick) == '0 && !purge_fire;

  // A purge that ends walks marks the record of a targeted hart, and the
  // record of a hart that waits on a walk of a targeted hart, whose result
  // the purge turns to RETRY one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_valid_q <= '0;
      join_pick_q  <= '0;
      join_id_q    <= '0;
      join_retry_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HARTS; h++) begin
        if (join_grant[h]) begin
          join_valid_q[h] <= 1'b0;
        end else if (purge_ends && (purge_targets_i[h] || (join_pick_q[h] & targeted) != '0)) begin
          join_retry_q[h] <= 1'b1;
        end
        if (s2_join && s2_hart_pick[h]) begin
          join_valid_q[h] <= 1'b1;
          join_pick_q[h]  <= join_pick;
          join_id_q[h]    <= s2_state.req.id;
          join_retry_q[h] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Memory requests, one outstanding per slot
  // ===========================================================================
  logic             [    NSLOT-1:0] mem_cand;
  logic             [    NSLOT-1:0] mem_grant;
  logic             [    NSLOT-1:0] mem_pick;
  logic             [    NSLOT-1:0] mem_lock_pick_q;
  logic             [SLOT_ID_W-1:0] mem_arb_slot;
  logic             [SLOT_ID_W-1:0] mem_sel;
  logic                             mem_fire;
  pt_walk_mem_req_t [    NSLOT-1:0] slot_req;

  assign mem_cand    = mem_pend_q & ~ended_q;
  assign mem_sel     = mem_lock_q ? mem_lock_slot_q : mem_arb_slot;
  assign mem_pick    = mem_lock_q ? mem_lock_pick_q : mem_grant;
  assign mem_valid_o = mem_lock_q || mem_cand != '0;
  assign mem_fire    = mem_valid_o && mem_ready_i;

  pt_rr_arb #(
      .N(NSLOT)
  ) u_mem_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (mem_cand),
      .advance_i    (mem_fire && !mem_lock_q),
      .grant_o      (mem_grant),
      .grant_index_o(mem_arb_slot)
  );

  // Each slot's request is formed beside the arbiter and then picked by the
  // one-hot grant, because the request goes on to the AXI AR outputs in the
  // same cycle.
  always_comb begin
    for (int unsigned s = 0; s < NSLOT; s++) begin
      logic dirty;
      slot_req[s]         = '0;
      slot_req[s].slot    = SLOT_ID_W'(s);
      slot_req[s].addr    = slot_q[s].vs_pte_pa;
      slot_req[s].compare = slot_q[s].vs_pte;
      dirty               = slot_q[s].req.access == ACC_STORE;
      if (slot_q[s].phase == PH_G_PTE || slot_q[s].phase == PH_G_AD) begin
        slot_req[s].addr    = slot_q[s].g_pte_pa;
        slot_req[s].compare = slot_q[s].g_pte;
        dirty = slot_q[s].gpur == GP_VSAD || (slot_q[s].gpur == GP_LEAF && dirty);
      end
      slot_req[s].atomic = slot_q[s].phase == PH_VS_AD || slot_q[s].phase == PH_G_AD;
      slot_req[s].swap   = slot_req[s].compare | pt_ad_bits(dirty);
      if (!slot_req[s].atomic) begin
        slot_req[s].compare = '0;
        slot_req[s].swap    = '0;
      end
    end
  end

  always_comb begin
    mem_o = '0;
    for (int unsigned s = 0; s < NSLOT; s++) begin
      mem_o |= mem_pick[s] ? slot_req[s] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_lock_q      <= 1'b0;
      mem_lock_slot_q <= '0;
      mem_lock_pick_q <= '0;
    end else begin
      mem_lock_q      <= mem_valid_o && !mem_ready_i;
      mem_lock_slot_q <= mem_sel;
      mem_lock_pick_q <= mem_pick;
    end
  end

  // ===========================================================================
  // Results: one per cycle, registered before the fan-out to the slices
  // ===========================================================================
  localparam int unsigned RSP_CAND = NSLOT + NUM_HARTS + 1;

  // Each hart's credits are counted as a thermometer code, bit i set while
  // more than i credits are left, so that a send or a return only shifts it
  logic [NUM_HARTS-1:0][WALK_RSP_BUF-1:0] credit_q;
  logic [NUM_HARTS-1:0]               credit_ok;
  logic [    NSLOT-1:0]               slot_cand;
  logic [ RSP_CAND-1:0]               rsp_cand;
  logic [ RSP_CAND-1:0]               rsp_grant;
  logic [    NSLOT-1:0]               slot_grant;
  logic                               join_cand;
  logic                               join_granted;
  logic                               rsp_send;
  logic [NUM_HARTS-1:0]               rsp_hart;
  pt_fill_t                           rsp_d;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      credit_ok[h] = credit_q[h][0];
    end
    for (int unsigned s = 0; s < NSLOT; s++) begin
      slot_cand[s] = done_q[s] && !answered_q[s] && (credit_ok & hart_pick_q[s]) != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Joined result, chosen one cycle ahead
  // ---------------------------------------------------------------------------
  // The joined walks of all harts share one candidate of the result arbiter.
  // It is chosen round-robin among the records whose slot is done and whose
  // hart has a credit, and its slot, id and hart are registered, so that the
  // grant selects the joined result beside the slot results and never reaches
  // a slot select through a record. The hart chosen for this cycle sits out
  // the next choice, because its record may leave in this cycle.
  logic [NUM_HARTS-1:0] join_ready;
  logic [NUM_HARTS-1:0] join_choice;
  logic [    NSLOT-1:0] join_choice_slot;
  logic [MSHR_ID_W-1:0] join_choice_id;
  logic [NUM_HARTS-1:0] join_next_q;
  logic [    NSLOT-1:0] join_next_slot_q;
  logic [MSHR_ID_W-1:0] join_next_id_q;
  pt_fill_t             join_d;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      join_ready[h] = join_valid_q[h] && (join_pick_q[h] & done_q) != '0 && credit_ok[h]
          && !join_next_q[h];
    end
    join_choice_slot = '0;
    join_choice_id   = '0;
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      join_choice_slot |= join_choice[h] ? join_pick_q[h] : '0;
      join_choice_id   |= join_choice[h] ? join_id_q[h] : '0;
    end
  end

  pt_rr_pick #(
      .N(NUM_HARTS)
  ) u_join_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (join_ready),
      .advance_i(1'b1),
      .grant_o  (join_choice)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_next_q      <= '0;
      join_next_slot_q <= '0;
      join_next_id_q   <= '0;
    end else begin
      join_next_q      <= join_choice;
      join_next_slot_q <= join_choice_slot;
      join_next_id_q   <= join_choice_id;
    end
  end

  always_comb begin
    join_d = '0;
    for (int unsigned s = 0; s < NSLOT; s++) begin
      join_d |= join_next_slot_q[s] ? result_q[s] : '0;
    end
    join_d.id = join_next_id_q;
    if ((join_next_q & join_retry_q) != '0) begin
      join_d.result = RES_RETRY;
    end
  end

  // The hart's own result can take its last credit in the cycle of the choice
  assign join_cand = (join_next_q & credit_ok) != '0;

  // Finished walks, the joined walk and stale requests share one arbiter
  assign rsp_cand = {join_cand, head_valid & head_stale & credit_ok, slot_cand};

  pt_rr_pick #(
      .N(RSP_CAND)
  ) u_rsp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rsp_cand),
      .advance_i(rsp_send),
      .grant_o  (rsp_grant)
  );

  assign slot_grant  = rsp_grant[NSLOT-1:0];
  assign stale_grant = rsp_grant[NSLOT+:NUM_HARTS];
  assign rsp_send    = rsp_cand != '0;

  assign join_granted = rsp_grant[RSP_CAND-1];
  assign join_grant   = join_granted ? join_next_q : '0;
  assign join_sent    = join_granted ? join_next_slot_q : '0;

  // The result is ORed from the one-hot grant, the joined result among the
  // slot results. A stale request answers RETRY with its own id.
  logic [MSHR_ID_W-1:0] stale_id;

  always_comb begin
    rsp_hart = stale_grant | join_grant;
    rsp_d    = join_granted ? join_d : '0;
    stale_id = '0;
    for (int unsigned s = 0; s < NSLOT; s++) begin
      rsp_hart |= slot_grant[s] ? hart_pick_q[s] : '0;
      rsp_d    |= slot_grant[s] ? result_q[s] : '0;
    end
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      stale_id |= stale_grant[h] ? head_req[h].id : '0;
    end
    if (stale_grant != '0) begin
      rsp_d.id     = stale_id;
      rsp_d.result = RES_RETRY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_rsp_valid_o <= '0;
      walk_rsp_o       <= '0;
      walk_stale_o     <= '0;
    end else begin
      walk_rsp_valid_o <= rsp_hart;
      walk_stale_o     <= stale_grant;
      if (rsp_send) begin
        walk_rsp_o <= rsp_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credits: one per entry of the slice's result buffer
  // ---------------------------------------------------------------------------
  logic [NUM_HARTS-1:0] credit_excess;

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_credit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[h] <= '1;
      end else if (walk_rsp_credit_i[h] && !rsp_hart[h]) begin
        credit_q[h] <= WALK_RSP_BUF'({credit_q[h], 1'b1});
      end else if (rsp_hart[h] && !walk_rsp_credit_i[h]) begin
        credit_q[h] <= credit_q[h] >> 1;
      end
    end

    assign credit_excess[h] = walk_rsp_credit_i[h] && !rsp_hart[h] && credit_q[h][WALK_RSP_BUF-1];
  end

  // ===========================================================================
  // Slot bookkeeping
  // ===========================================================================

  // An ended walk answers RETRY once nothing of it is in flight. A slot whose
  // result is sent in the same cycle may be retired as well, which keeps the
  // result arbiter off the result registers: the result has already left and
  // the send frees the slot.
  logic [NSLOT-1:0] retire;

  always_comb begin
    for (int unsigned s = 0; s < NSLOT; s++) begin
      retire[s] = ended_q[s] && busy_q[s] && !pipe_q[s] && !mem_out_q[s]
          && !(mem_valid_o && mem_sel == SLOT_ID_W'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      pass_q       <= '0;
      mem_pend_q   <= '0;
      mem_out_q    <= '0;
      pipe_q       <= '0;
      done_q       <= '0;
      ended_q      <= '0;
      fill_right_q <= '0;
      ctx_live_q   <= '0;
      lead_q       <= '0;
      answered_q   <= '0;
      slot_q       <= '0;
      result_q     <= '0;
      for (int unsigned s = 0; s < NSLOT; s++) begin
        hart_q[s]      <= '0;
        hart_pick_q[s] <= '0;
      end
    end else begin

      // S2 write back. A joining walk is freed at once. Its first step never
      // finishes the walk, because the lead walk would have finished in its
      // own first step and is no target, and in the NATIVE build a first
      // step never passes, so those two writes need no join term.
      if (s2_valid_q) begin
        slot_q[s2_slot_q] <= step_slot;
        pipe_q[s2_slot_q] <= 1'b0;
        lead_q[s2_slot_q] <= !s2_join;
        if (!ended_q[s2_slot_q]) begin
          mem_pend_q[s2_slot_q] <= step_issue && !s2_join;
          pass_q[s2_slot_q]     <= step_pass && !loop_take && !(HYP && s2_join);
          done_q[s2_slot_q]     <= step_done;
          if (step_done) begin
            result_q[s2_slot_q] <= step_result;
          end
        end
        if (s2_join) begin
          busy_q[s2_slot_q] <= 1'b0;
        end
      end

      // Entry to S1
      if (s1_load) begin
        pipe_q[s1_load_slot] <= 1'b1;
        pass_q[s1_load_slot] <= 1'b0;
      end

      // Memory
      if (mem_fire) begin
        mem_pend_q[mem_sel] <= 1'b0;
        mem_out_q[mem_sel]  <= 1'b1;
      end
      if (mem_rsp_valid_i) begin
        mem_out_q[mem_rsp_i.slot] <= 1'b0;
      end

      // Ended walks
      for (int unsigned s = 0; s < NSLOT; s++) begin
        if (retire[s]) begin
          pass_q[s]          <= 1'b0;
          mem_pend_q[s]      <= 1'b0;
          done_q[s]          <= 1'b1;
          slot_q[s].phase    <= PH_DONE;
          result_q[s]        <= '0;
          result_q[s].id     <= slot_q[s].req.id;
          result_q[s].result <= RES_RETRY;
        end
      end

      // Shootdown: no walk in flight may fill, and other actions than ADDR end
      // the walks of targeted harts
      if (purge_fire) begin
        fill_right_q <= '0;
      end
      if (purge_ends) begin
        ended_q <= ended_q | (busy_q & targeted);
      end

      // Context change: the hart's walks may no longer fill or hit
      for (int unsigned s = 0; s < NSLOT; s++) begin
        if ((csr_changed & hart_pick_q[s]) != '0 || (check_lost && check_pick_q[s])) begin
          fill_right_q[s] <= 1'b0;
          ctx_live_q[s]   <= 1'b0;
        end
      end

      // Result sent. A slot stays busy until its own result and every
      // joined result have left.
      for (int unsigned s = 0; s < NSLOT; s++) begin
        if (slot_grant[s] && join_pending[s]) begin
          answered_q[s] <= 1'b1;
        end
        if (slot_grant[s] && !join_pending[s]
            || join_sent[s] && answered_q[s] && !join_shared[s]) begin
          busy_q[s]     <= 1'b0;
          done_q[s]     <= 1'b0;
          ended_q[s]    <= 1'b0;
          answered_q[s] <= 1'b0;
        end
      end

      // New walk
      if (accept) begin
        busy_q[free_slot]       <= 1'b1;
        pass_q[free_slot]       <= 1'b1;
        done_q[free_slot]       <= 1'b0;
        ended_q[free_slot]      <= purge_ends && (purge_targets_i & accept_grant) != '0;
        fill_right_q[free_slot] <= (head_fill_right & accept_grant) != '0 && !purge_fire;
        ctx_live_q[free_slot]   <= 1'b1;
        lead_q[free_slot]       <= 1'b0;
        hart_q[free_slot]       <= accept_hart;
        hart_pick_q[free_slot]  <= accept_grant;
        slot_q[free_slot]       <= '0;
        slot_q[free_slot].req   <= accept_req;
        slot_q[free_slot].phase <= PH_LOOK;
      end
    end
  end

  // Restart event, registered for the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_event_o <= 1'b0;
    end else begin
      restart_event_o <= s2_live && step_restart;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifdef PT_ASSERTIONS_ON
  // A fill is made by a walk whose context was live in the cycle before
  logic         pwc_fill;
  pt_hart_ctx_t fill_prev_csr;
  logic         fill_context_live;

  always_comb begin
    fill_prev_csr       = '0;
    fill_prev_csr.satp  = csr_prev_q[hart_q[s2_slot_q]][2*XLEN+:XLEN];
    fill_prev_csr.vsatp = csr_prev_q[hart_q[s2_slot_q]][XLEN+:XLEN];
    fill_prev_csr.hgatp = csr_prev_q[hart_q[s2_slot_q]][0+:XLEN];
  end

  assign pwc_fill          = u_pwc.fill_vs_i || u_pwc.fill_g_i || u_pwc.fill_nest_i;

  // Each credit count a thermometer code
  logic [NUM_HARTS-1:0] credit_code_bad;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      credit_code_bad[h] = !$onehot({1'b0, credit_q[h]} + 1'b1);
    end
  end

  // The one-hot hart of each busy slot
  logic [NSLOT-1:0] hart_pick_wrong;

  always_comb begin
    for (int unsigned s = 0; s < NSLOT; s++) begin
      hart_pick_wrong[s] = busy_q[s] && hart_pick_q[s] != NUM_HARTS'(1) << hart_q[s];
    end
  end
  assign fill_context_live = pt_ctx_live(s2_state.req.ctx, fill_prev_csr);

  // Each valid join record on one busy slot, a record answered once, and the
  // chosen joined walk a valid record on a done slot
  logic [NUM_HARTS-1:0] join_record_bad;
  logic [NUM_HARTS-1:0] join_grant_q;
  logic                 join_next_bad;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      join_record_bad[h] = join_valid_q[h]
          && !($onehot(join_pick_q[h]) && (join_pick_q[h] & busy_q) != '0);
    end
    join_next_bad = (join_next_q & ~join_valid_q) != '0
        || (join_next_slot_q & ~(busy_q & done_q)) != '0;
    for (int unsigned h = 0; h < NUM_HARTS; h++) begin
      join_next_bad |= join_next_q[h]
          && (join_next_slot_q != join_pick_q[h] || join_next_id_q != join_id_q[h]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_grant_q <= '0;
    end else begin
      join_grant_q <= join_grant;
    end
  end
`endif

  `PT_ASSERT_ONEHOT0(walk_rsp_onehot, walk_rsp_valid_o)
  `PT_ASSERT(walk_accept_into_free, accept |-> !busy_q[free_slot])
  `PT_ASSERT(walk_accept_fresh, accept |-> head_valid[accept_hart] && !head_stale[accept_hart])
  `PT_ASSERT(walk_stale_not_walked, (stale_grant & accept_grant & {NUM_HARTS{accept}}) == '0)
  `PT_ASSERT(walk_rsp_needs_credit, (rsp_hart & ~credit_ok) == '0)
  `PT_ASSERT(walk_credit_no_excess, credit_excess == '0)
  `PT_ASSERT(walk_credit_code, credit_code_bad == '0)
  `PT_ASSERT(walk_answer_once, (slot_grant & ~(busy_q & done_q)) == '0)
  `PT_ASSERT(walk_stale_answer, walk_stale_o != '0 |-> walk_rsp_valid_o == walk_stale_o
             && walk_rsp_o.result == RES_RETRY)
  `PT_ASSERT(mem_one_outstanding, mem_valid_o |-> !mem_out_q[mem_sel] && mem_pend_q[mem_sel])
  `PT_ASSERT(mem_rsp_expected, mem_rsp_valid_i |-> mem_out_q[mem_rsp_i.slot])
  `PT_ASSERT(slot_flags_need_busy,
             ((pass_q | mem_pend_q | mem_out_q | pipe_q | done_q | ended_q) & ~busy_q) == '0)
  `PT_ASSERT(slot_done_alone, (done_q & (pass_q | mem_pend_q | mem_out_q | pipe_q)) == '0)
  `PT_ASSERT(slot_pend_or_out, (mem_pend_q & mem_out_q) == '0)
  `PT_ASSERT(step_slot_in_pipe, s2_valid_q |-> pipe_q[s2_slot_q])
  `PT_ASSERT(s1_pick_matches_slot, s1_valid_q |-> s1_pick_q == NSLOT'(1) << s1_slot_q
                                  && s1_key_pick_q == s1_pick_q)
  `PT_ASSERT(s2_pick_matches_slot, s2_valid_q |-> s2_pick_q == NSLOT'(1) << s2_slot_q)
  `PT_ASSERT(
      pwc_fill_right,
      (u_pwc.fill_vs_i || u_pwc.fill_g_i || u_pwc.fill_nest_i) |-> fill_right_q[s2_slot_q] && !ended_q[s2_slot_q])
  `PT_ASSERT(pwc_hit_live, s2_live && (s2_vs_hit || s2_g_hit || s2_nest_hit) |-> fill_context_live)
  `PT_ASSERT(pwc_fill_checked, pwc_fill |-> !(check_valid_q && check_slot_q == s2_slot_q))
  `PT_ASSERT(pwc_fill_live_context, pwc_fill |-> fill_context_live)
  `PT_ASSERT(walk_check_busy, check_valid_q |-> busy_q[check_slot_q])
  `PT_ASSERT(walk_hart_pick, hart_pick_wrong == '0)
  `PT_ASSERT(ended_no_issue, mem_valid_o && !mem_lock_q |-> !ended_q[mem_sel])
  `PT_ASSERT(mem_pick_matches_sel, mem_valid_o |-> mem_pick == NSLOT'(1) << mem_sel)
  `PT_ASSERT(join_record_slot_busy, join_record_bad == '0)
  `PT_ASSERT(join_answer_after_done, join_next_bad == 0)
  `PT_ASSERT(join_answer_once, (join_grant & ~join_valid_q) == '0
             && (join_grant_q & join_valid_q) == '0)
  `PT_ASSERT(join_next_onehot, $onehot0(join_next_q) && $onehot0(join_next_slot_q)
             && (join_next_q == '0) == (join_next_slot_q == '0))
  `PT_ASSERT(join_into_lead, s2_join |-> $onehot(join_pick) && (join_pick & lead_q & busy_q
             & ~done_q & ~ended_q & ~s2_pick_q) == join_pick)
  `PT_ASSERT(join_first_step, s2_join |-> s2_state.phase == PH_LOOK && !pwc_fill && !step_done
             && (HYP || !step_pass))
  `PT_ASSERT(join_answered_waits, (answered_q & ~(busy_q & done_q & join_pending)) == '0)
  `PT_COVER(walk_restarted, s2_live && step_restart)
  `PT_COVER(walk_ended_in_flight, purge_ends && (busy_q & targeted & mem_out_q) != '0)
  `PT_COVER(walk_past_addr_purge, purge_fire && !purge_ends && (busy_q & targeted & mem_out_q) != '0)
  `PT_COVER(walk_answered_stale, stale_grant != '0)
  `PT_COVER(walk_stale_beside_walk, stale_grant != '0 && accept)
  `PT_COVER(walk_waits_for_credit, done_q != '0 && slot_cand == '0)
  `PT_COVER(walk_joined, s2_join)
  `PT_COVER(walk_join_shared, join_shared != '0)
  `PT_COVER(walk_joined_answer_first, (join_sent & ~answered_q) != '0)
  `PT_COVER(walk_joined_retry, (join_grant & join_retry_q) != '0)
  `PT_ASSERT_STABLE(mem_req_stable, mem_valid_o, mem_ready_i, mem_o)
  `PT_ASSERT_KNOWN(walk_rsp_known, walk_rsp_valid_o != '0 ? walk_rsp_o : '0)
  `PT_ASSERT_KNOWN(mem_req_known, mem_valid_o ? mem_o : '0)

endmodule
