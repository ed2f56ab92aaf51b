// =============================================================================
// pt_l1tlb.sv : fully associative ITLB or DTLB
// =============================================================================

`include "pt_assert.svh"

module pt_l1tlb
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
    parameter int unsigned ENTRIES = 48
) (
    input logic clk_i,
    // The reset also disables the assertions, which lint reads as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Hart port
    input  logic          req_valid_i,
    output logic          req_ready_o,
    input  pt_xlate_req_t req_i,
    input  pt_hart_ctx_t  csr_i,
    input  pt_hart_ctx_t  live_csr_i,
    output logic          rsp_valid_o,
    output pt_xlate_rsp_t rsp_o,

    // Misses to the L2 slice
    output logic         miss_valid_o,
    input  logic         miss_ready_i,
    output pt_miss_req_t miss_o,
    input  logic         fill_valid_i,
    input  pt_fill_t     fill_i,

    // Shootdown agent
    input  logic                       hold_i,
    input  logic                       epoch_bump_i,
    input  logic                       flush_i,
    output logic                       drained_o,
    output logic                       busy_o,
    output logic                       starving_o,
    input  logic                       purge_valid_i,
    output logic                       purge_ready_o,
    input  pt_purge_t                  purge_i,
    output logic      [AGENT_FIFO-1:0] purge_done_o,

    // Error log
    output logic    err_valid_o,
    output pt_err_t err_o,

    // Entries removed by actions
    output pt_purge_count_t purge_count_o
);

  // verilog_format: off
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned PAD     = 1 << INDEX_W;
  // verilog_format: on

  // The error report names the array; the DTLB is the larger of the two
  localparam bit DTLB = ENTRIES == DTLB_ENTRIES;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic pt_exc_e fault_cause(input pt_fault_e kind, input pt_access_e access);
    unique case (kind)
      FLT_GUEST: begin
        return access == ACC_FETCH ? EXC_INST_GUEST
             : access == ACC_LOAD  ? EXC_LOAD_GUEST : EXC_STORE_GUEST;
      end
      FLT_ACCESS: begin
        return access == ACC_FETCH ? EXC_INST_ACCESS
             : access == ACC_LOAD  ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      end
      default: begin
        return access == ACC_FETCH ? EXC_INST_PAGE
             : access == ACC_LOAD  ? EXC_LOAD_PAGE : EXC_STORE_PAGE;
      end
    endcase
  endfunction

  // Fault answer; tval2 holds the guest physical address shifted right by 2
  function automatic pt_xlate_rsp_t fault_rsp(
      input logic [TAG_W-1:0] tag, input logic [XLEN-1:0] va, input pt_access_e access,
      input pt_fault_e kind, input logic implicit, input logic [XLEN-1:0] gpa);
    pt_xlate_rsp_t rsp;
    rsp          = '0;
    rsp.tag      = tag;
    rsp.fault    = 1'b1;
    rsp.cause    = fault_cause(kind, access);
    rsp.tval     = va;
    rsp.implicit = implicit;
    if (kind == FLT_GUEST) begin
      rsp.tval2 = implicit ? gpa >> 2 : {gpa[XLEN-1:12], va[11:0]} >> 2;
    end
    return rsp;
  endfunction

  function automatic pt_xlate_rsp_t paddr_rsp(input logic [TAG_W-1:0] tag,
                                              input logic [PA_W-1:0] paddr);
    pt_xlate_rsp_t rsp;
    rsp       = '0;
    rsp.tag   = tag;
    rsp.paddr = paddr;
    return rsp;
  endfunction

  // ===========================================================================
  // Stage 1: accept or replay, compare every entry
  // ===========================================================================
  logic                        replay_valid;
  pt_xlate_req_t               replay_req;
  pt_wctx_t                    replay_ctx;
  logic                        replay_fault;
  logic                        replay_walk;
  logic                        accept;
  logic                        s1_valid;
  pt_xlate_req_t               s1_req;
  pt_wctx_t                    s1_ctx;
  logic                        s1_ident;
  logic                        s1_vs_bare;
  logic                        s1_fault;
  logic                        s1_va_ok;
  logic          [ENTRIES-1:0] s1_hit;

  // Replays go ahead of new requests. The port is also closed while the unit
  // is held in reset, so that no request is taken and then lost.
  assign req_ready_o = rst_ni && !hold_i && !replay_valid;
  assign accept      = req_valid_i && req_ready_o;
  assign s1_valid    = replay_valid || accept;
  assign s1_req      = replay_valid ? replay_req : req_i;
  assign s1_ctx      = replay_valid ? replay_ctx : pt_make_wctx(csr_i, req_i.virt);
  assign s1_ident    = s1_ctx.s_mode == MODE_BARE && (!s1_ctx.virt || s1_ctx.g_mode == MODE_BARE);
  assign s1_vs_bare  = s1_ctx.virt && s1_ctx.s_mode == MODE_BARE;

  logic                        s2_valid_q;
  logic                        s2_replay_q;
  pt_xlate_req_t               s2_req_q;
  pt_wctx_t                    s2_ctx_q;
  logic                        s2_ident_q;
  logic                        s2_va_ok_q;
  logic                        s2_fault_q;
  logic                        s2_walk_q;
  logic                        s2_gone_q;
  logic          [ENTRIES-1:0] s2_hit_q;
  logic          [ENTRIES-1:0] entry_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid;
    end
  end

  // A replayed fault answer needs no lookup
  assign s1_fault = replay_valid && replay_fault;
  assign s1_va_ok = pt_vpn_in_range(s1_req.vaddr[XLEN-1:12], s1_ctx);

  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      s2_req_q    <= s1_req;
      s2_replay_q <= replay_valid;
      s2_ctx_q    <= s1_ctx;
      s2_ident_q  <= s1_ident && !s1_fault;
      s2_va_ok_q  <= s1_va_ok;
      s2_fault_q  <= s1_fault;
      s2_walk_q   <= replay_valid && replay_walk;
      s2_gone_q   <= replay_valid && !pt_ctx_live(replay_ctx, live_csr_i);
      s2_hit_q    <= s1_ident || s1_fault ? '0 : s1_hit & entry_kept;
    end
  end

  // ===========================================================================
  // Stage 2: select, check, answer or leave for the wait buffer
  // ===========================================================================
  logic          [ENTRIES-1:0] entry_valid;
  logic          [ENTRIES-1:0] entry_fill_hit;
  pt_tlb_entry_t [ENTRIES-1:0] entries;
  logic          [ENTRIES-1:0] s2_hit;
  logic          [    PAD-1:0] hit_any;
  logic          [    PAD-1:0] hit_many;
  logic                        multi_hit;
  logic                        single_hit;
  logic          [INDEX_W-1:0] hit_index;
  logic          [INDEX_W-1:0] hit_first;
  // Only the translation fields of the selected entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  pt_tlb_entry_t               hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        parity_err;
  logic                        good_hit;
  logic                        hit_page_fault;
  logic                        hit_must_walk;
  logic          [   PA_W-1:0] hit_paddr;

  // Entries cleared while the request was in stage 1 were already dropped from
  // the hit vector as it was registered, so no valid bit is on the way to the
  // stage 2 outcome. A hit on the fill then written comes from the array,
  // registered at the entry that the fill went to and masked the same way.
  assign s2_hit = s2_hit_q | entry_fill_hit;

  // Two or more hits, as a balanced tree
  always_comb begin
    hit_any  = PAD'(s2_hit);
    hit_many = '0;
    for (int unsigned width = PAD >> 1; width >= 1; width >>= 1) begin
      for (int unsigned node = 0; node < width; node++) begin
        hit_many[node] = hit_many[2*node] || hit_many[2*node+1]
                      || (hit_any[2*node] && hit_any[2*node+1]);
        hit_any[node] = hit_any[2*node] || hit_any[2*node+1];
      end
    end
  end

  assign multi_hit  = hit_many[0];
  assign single_hit = hit_any[0] && !multi_hit;
  assign good_hit   = single_hit && !parity_err;

  always_comb begin
    hit_index = '0;
    hit_first = '0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      hit_index |= s2_hit[index] ? INDEX_W'(index) : '0;
    end
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (s2_hit[index]) begin
        hit_first = INDEX_W'(index);
      end
    end
  end

  pt_l1tlb_check u_hit_check (
      .virt_i      (hit_entry.virt),
      .vs_bare_i   (hit_entry.vs_bare),
      .size_i      (hit_entry.size),
      .ppn_i       (hit_entry.ppn),
      .perm_i      (hit_entry.perm),
      .gperm_i     (hit_entry.gperm),
      .vaddr_i     (s2_req_q.vaddr),
      .access_i    (s2_req_q.access),
      .priv_u_i    (s2_req_q.priv_u),
      .hlvx_i      (s2_req_q.hlvx),
      .sum_i       (s2_ctx_q.sum),
      .mxr_i       (s2_ctx_q.mxr),
      .g_mxr_i     (s2_ctx_q.g_mxr),
      .gone_i      (s2_gone_q),
      .page_fault_o(hit_page_fault),
      .must_walk_o (hit_must_walk),
      .paddr_o     (hit_paddr)
  );

  // ---------------------------------------------------------------------------
  // Answer from a fill, straight to the request that made the miss
  // ---------------------------------------------------------------------------
  logic                          fill_stale;
  logic                          fill_lost;
  // The answer takes the owner's page, access and permission flags
  /* verilator lint_off UNUSEDSIGNAL */
  pt_miss_req_t                  owner_req;
  /* verilator lint_on UNUSEDSIGNAL */
  pt_miss_req_t  [L1_MISSES-1:0] miss_req;
  logic          [L1_MISSES-1:0] miss_lost;
  logic          [L1_MISSES-1:0] owner_answers;
  logic          [    TAG_W-1:0] owner_tag;
  logic          [         11:0] owner_offset;
  logic          [     XLEN-1:0] owner_va;
  logic                          answer_valid;
  logic                          direct_answer;
  pt_xlate_rsp_t                 direct_rsp;
  logic                          fill_page_fault;
  logic                          fill_must_walk;
  logic          [     PA_W-1:0] fill_paddr;
  logic          [MISS_ID_W-1:0] fill_id;

  // Every live answer frees its miss entry; a stale one or a RETRY asks
  // again. The owner takes the response register in the cycle after a live
  // answer, so the request then in stage 2 goes back to the wait buffer and
  // replays.
  assign fill_id      = fill_i.id[MISS_ID_W-1:0];
  assign owner_va     = {owner_req.vpn, owner_offset};
  assign answer_valid = fill_valid_i && !fill_stale && fill_i.result != RES_RETRY;

  pt_l1tlb_check u_fill_check (
      .virt_i      (fill_i.entry.virt),
      .vs_bare_i   (fill_i.entry.vs_bare),
      .size_i      (fill_i.entry.size),
      .ppn_i       (fill_i.entry.ppn),
      .perm_i      (fill_i.entry.perm),
      .gperm_i     (fill_i.entry.gperm),
      .vaddr_i     (owner_va),
      .access_i    (owner_req.access),
      .priv_u_i    (owner_req.priv_u),
      .hlvx_i      (owner_req.hlvx),
      .sum_i       (owner_req.ctx.sum),
      .mxr_i       (owner_req.ctx.mxr),
      .g_mxr_i     (owner_req.ctx.g_mxr),
      .gone_i      (fill_lost && !owner_req.must_walk),
      .page_fault_o(fill_page_fault),
      .must_walk_o (fill_must_walk),
      .paddr_o     (fill_paddr)
  );

  always_comb begin
    if (fill_i.result == RES_FAULT) begin
      direct_rsp = fault_rsp(
        owner_tag,
        owner_va,
        owner_req.access,
        fill_i.fault.kind,
        fill_i.fault.implicit,
        fill_i.fault.gpa
      );
    end else if (fill_page_fault) begin
      direct_rsp = fault_rsp(owner_tag, owner_va, owner_req.access, FLT_PAGE, 1'b0, '0);
    end else begin
      direct_rsp = paddr_rsp(owner_tag, fill_paddr);
    end
  end

  // The fill is checked against the request of every miss entry and the
  // answer's id selects the result, so the owner's fields are not selected
  // ahead of the check. Only the must-walk outcome of these checks is used.
  for (genvar id = 0; id < L1_MISSES; id++) begin : g_owner
    logic            must_walk;
    /* verilator lint_off UNUSEDSIGNAL */
    logic            page_fault;
    logic [PA_W-1:0] paddr;
    /* verilator lint_on UNUSEDSIGNAL */

    pt_l1tlb_check u_check (
        .virt_i      (fill_i.entry.virt),
        .vs_bare_i   (fill_i.entry.vs_bare),
        .size_i      (fill_i.entry.size),
        .ppn_i       (fill_i.entry.ppn),
        .perm_i      (fill_i.entry.perm),
        .gperm_i     (fill_i.entry.gperm),
        .vaddr_i     ({miss_req[id].vpn, 12'h000}),
        .access_i    (miss_req[id].access),
        .priv_u_i    (miss_req[id].priv_u),
        .hlvx_i      (miss_req[id].hlvx),
        .sum_i       (miss_req[id].ctx.sum),
        .mxr_i       (miss_req[id].ctx.mxr),
        .g_mxr_i     (miss_req[id].ctx.g_mxr),
        .gone_i      (miss_lost[id] && !miss_req[id].must_walk),
        .page_fault_o(page_fault),
        .must_walk_o (must_walk),
        .paddr_o     (paddr)
    );

    assign owner_answers[id] = fill_i.result == RES_FAULT || !must_walk;
  end

  assign direct_answer = answer_valid && owner_answers[fill_id];

  // ---------------------------------------------------------------------------
  // Stage 2 outcome
  // ---------------------------------------------------------------------------
  // The record keeps the whole answer; its access fields are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  pt_fault_info_t                 record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           s2_answer;
  pt_xlate_rsp_t                  s2_rsp;
  logic                           s2_must_walk;
  logic                           s2_done;
  logic                           join_valid;
  logic           [MISS_ID_W-1:0] join_id;
  logic                           join_plain;
  logic                           join_walk;
  logic                           free_valid;
  logic           [MISS_ID_W-1:0] free_id;
  logic                           put_valid;
  logic                           put_wait_fill;
  logic                           put_wait_entry;
  logic                           alloc_valid;
  logic                           alloc_block;
  pt_miss_req_t                   alloc_req;

  always_comb begin
    if (s2_ident_q) begin
      s2_rsp = paddr_rsp(s2_req_q.tag, s2_req_q.vaddr[PA_W-1:0]);
    end else if (s2_fault_q) begin
      s2_rsp = fault_rsp(s2_req_q.tag, s2_req_q.vaddr, s2_req_q.access, record.kind,
                         record.implicit, record.gpa);
    end else if (hit_page_fault) begin
      s2_rsp = fault_rsp(s2_req_q.tag, s2_req_q.vaddr, s2_req_q.access, FLT_PAGE, 1'b0, '0);
    end else begin
      s2_rsp = paddr_rsp(s2_req_q.tag, hit_paddr);
    end
  end

  // The outcome is formed for a sound hit and for a parity error or second
  // hit, which misses as if nothing had hit. The error comes last out of the
  // parity tree, so it only selects between the two at the last gates. A fill
  // answer sends the stage 2 request to the wait buffer as ready.
  logic no_lookup;
  logic early_walk;
  logic sound_answer;
  logic sound_walk;
  logic hit_error;
  logic may_alloc;
  logic sound_join;
  logic error_join;
  logic sound_fill;
  logic error_fill;
  logic miss_base;

  assign no_lookup      = s2_ident_q || s2_fault_q;
  assign early_walk     = !no_lookup && (!s2_va_ok_q || s2_walk_q);
  assign sound_answer   = no_lookup || (hit_any[0] && !early_walk && !hit_must_walk);
  assign sound_walk     = early_walk || (hit_any[0] && hit_must_walk);
  assign hit_error      = multi_hit || parity_err;
  assign s2_answer      = sound_answer && !hit_error;
  assign s2_must_walk   = hit_error ? early_walk : sound_walk;

  assign may_alloc      = free_valid && !alloc_block;
  assign sound_join     = sound_walk ? join_walk : join_plain;
  assign error_join     = early_walk ? join_walk : join_plain;
  assign sound_fill     = !sound_answer && (sound_join || may_alloc);
  assign error_fill     = error_join || may_alloc;
  assign miss_base      = s2_valid_q && !answer_valid;

  assign s2_done        = miss_base && s2_answer;
  assign put_valid      = s2_valid_q && (answer_valid || !s2_answer);
  assign put_wait_fill  = miss_base && (hit_error ? error_fill : sound_fill);
  assign put_wait_entry = miss_base && (hit_error ? !error_fill : !sound_answer && !sound_fill);
  assign alloc_valid    = put_wait_fill && may_alloc && !(hit_error ? error_join : sound_join);

  always_comb begin
    alloc_req           = '0;
    alloc_req.vpn       = s2_req_q.vaddr[XLEN-1:12];
    alloc_req.access    = s2_req_q.access;
    alloc_req.priv_u    = s2_req_q.priv_u;
    alloc_req.hlvx      = s2_req_q.hlvx;
    alloc_req.must_walk = s2_must_walk;
    alloc_req.ctx       = s2_ctx_q;
  end

  // ===========================================================================
  // Response, error report and request tracking
  // ===========================================================================
  logic                        rsp_valid_d;
  pt_xlate_rsp_t               rsp_d;
  logic                        err_multi;
  logic                        err_parity;
  logic          [ENTRIES-1:0] err_clear;
  logic          [L1_TAGS-1:0] inflight_q;
  logic          [L1_TAGS-1:0] inflight_d;

  assign rsp_valid_d = direct_answer || s2_done;
  assign rsp_d       = answer_valid ? direct_rsp : s2_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= rsp_valid_d;
    end
  end

  // The data register loads whenever an answer is possible, so the late hit
  // outcome drives only the valid bit
  always_ff @(posedge clk_i) begin
    if (s2_valid_q || fill_valid_i) begin
      rsp_o <= rsp_d;
    end
  end

  // A parity error or a second hit clears the entries concerned and misses
  assign err_multi  = s2_valid_q && multi_hit;
  assign err_parity = s2_valid_q && single_hit && parity_err;
  assign err_clear  = err_multi || err_parity ? s2_hit : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= err_multi || err_parity;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_multi || err_parity) begin
      err_o            <= '0;
      err_o.kind       <= err_multi ? ERR_L1_MULTIHIT : ERR_L1_PARITY;
      err_o.info[15:8] <= 8'(hit_first);
      err_o.info[0]    <= DTLB;
    end
  end

  // The two answer sources clear their tags apart, so the late outcome does
  // not select the tag
  always_comb begin
    inflight_d = inflight_q;
    if (direct_answer) begin
      inflight_d[owner_tag] = 1'b0;
    end
    if (s2_done) begin
      inflight_d[s2_req_q.tag] = 1'b0;
    end
    if (accept) begin
      inflight_d[req_i.tag] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Windows seen by each request
  // ---------------------------------------------------------------------------
  // A request that waits for a miss entry, or whose replay misses again and
  // takes a fresh entry, has no miss that counts its windows. Each request
  // therefore counts the windows opened while it is in flight, and one that
  // has seen STALE_LIMIT of them holds off the next window as a starving
  // miss does.
  localparam int unsigned WINDOW_CNT_W = $clog2(STALE_LIMIT + 1);

  logic [L1_TAGS-1:0][WINDOW_CNT_W-1:0] windows_q;
  logic [L1_TAGS-1:0]                   request_starving;
  logic                                 miss_starving;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      windows_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < L1_TAGS; tag++) begin
        if (epoch_bump_i && inflight_q[tag] && windows_q[tag] != WINDOW_CNT_W'(STALE_LIMIT)) begin
          windows_q[tag] <= windows_q[tag] + 1'b1;
        end
      end
      if (accept) begin
        windows_q[req_i.tag] <= '0;
      end
    end
  end

  always_comb begin
    for (int unsigned tag = 0; tag < L1_TAGS; tag++) begin
      request_starving[tag] = inflight_q[tag] && windows_q[tag] == WINDOW_CNT_W'(STALE_LIMIT);
    end
  end

  assign starving_o = miss_starving || request_starving != '0;

  // ===========================================================================
  // Units
  // ===========================================================================
  logic                 write_valid;
  logic [  ENTRIES-1:0] purge_clear;
  logic                 purge_busy;
  logic                 miss_busy;
  logic [L1_MISSES-1:0] miss_entry_busy;

  // A fill is not written in a cycle in which a purge compares, so that no
  // entry is written behind the compare. Only a stale fill can meet a purge.
  // Nor is the answer of a miss whose context has changed since it was taken.
  assign write_valid = fill_valid_i && fill_i.result == RES_LEAF && !fill_stale && !fill_lost
                    && !flush_i;

  pt_l1tlb_array #(
      .ENTRIES(ENTRIES)
  ) u_array (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_valid_i   (s1_valid && !s1_ident && !s1_fault),
      .lookup_vpn_i     (s1_req.vaddr[VPN_W+11:12]),
      .lookup_virt_i    (s1_ctx.virt),
      .lookup_vs_bare_i (s1_vs_bare),
      .lookup_asid_i    (s1_ctx.asid),
      .lookup_vmid_i    (s1_ctx.vmid),
      .lookup_hit_o     (s1_hit),
      .read_select_i    (s2_hit),
      .read_entry_o     (hit_entry),
      .read_parity_err_o(parity_err),
      .write_valid_i    (write_valid),
      .write_entry_i    (fill_i.entry),
      .write_block_i    (purge_busy),
      .clear_i          (err_clear | purge_clear),
      .flush_i          (flush_i),
      .touch_valid_i    (s2_valid_q && good_hit),
      .touch_index_i    (hit_index),
      .valid_o          (entry_valid),
      .kept_o           (entry_kept),
      .fill_hit_o       (entry_fill_hit),
      .entries_o        (entries)
  );

  pt_l1tlb_purge #(
      .ENTRIES(ENTRIES)
  ) u_purge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .purge_valid_i(purge_valid_i),
      .purge_ready_o(purge_ready_o),
      .purge_i      (purge_i),
      .purge_done_o (purge_done_o),
      .valid_i      (entry_valid),
      .entries_i    (entries),
      .clear_o      (purge_clear),
      .busy_o       (purge_busy),
      .count_o      (purge_count_o)
  );

  pt_l1tlb_miss u_miss (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .live_csr_i     (live_csr_i),
      .key_vpn_i      (s2_req_q.vaddr[XLEN-1:12]),
      .key_ctx_i      (s2_ctx_q),
      .key_must_walk_i(s2_must_walk),
      .key_access_i   (s2_req_q.access),
      .join_valid_o   (join_valid),
      .join_id_o      (join_id),
      .join_plain_o   (join_plain),
      .join_walk_o    (join_walk),
      .free_valid_o   (free_valid),
      .free_id_o      (free_id),
      .alloc_valid_i  (alloc_valid),
      .alloc_req_i    (alloc_req),
      .alloc_tag_i    (s2_req_q.tag),
      .alloc_offset_i (s2_req_q.vaddr[11:0]),
      .fill_valid_i   (fill_valid_i),
      .fill_id_i      (fill_id),
      .fill_retry_i   (fill_i.result == RES_RETRY),
      .fill_stale_o   (fill_stale),
      .fill_lost_o    (fill_lost),
      .fill_req_o     (owner_req),
      .fill_tag_o     (owner_tag),
      .fill_offset_o  (owner_offset),
      .entry_req_o    (miss_req),
      .entry_lost_o   (miss_lost),
      .hold_i         (hold_i),
      .epoch_bump_i   (epoch_bump_i),
      .busy_o         (miss_busy),
      .entry_busy_o   (miss_entry_busy),
      .starving_o     (miss_starving),
      .miss_valid_o   (miss_valid_o),
      .miss_ready_i   (miss_ready_i),
      .miss_o         (miss_o)
  );

  pt_l1tlb_wait u_wait (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .put_load_i      (s2_valid_q),
      .put_valid_i     (put_valid),
      .put_req_i       (s2_req_q),
      .put_ctx_i       (s2_ctx_q),
      .put_wait_fill_i (put_wait_fill),
      .put_wait_entry_i(put_wait_entry),
      .put_fault_i     (s2_fault_q),
      .put_miss_id_i   (join_valid ? join_id : free_id),
      .answer_valid_i  (answer_valid),
      .answer_id_i     (fill_id),
      .answer_result_i (fill_i.result),
      .answer_fault_i  (fill_i.fault),
      .owner_tag_i     (owner_tag),
      .owner_done_i    (direct_answer),
      .answer_walk_i   (answer_valid && !direct_answer),
      .wake_i          (answer_valid),
      .miss_busy_i     (miss_entry_busy),
      .miss_req_i      (miss_req),
      .alloc_replay_i  (s2_replay_q),
      .alloc_tag_i     (s2_req_q.tag),
      .alloc_block_o   (alloc_block),
      .replay_valid_o  (replay_valid),
      .replay_req_o    (replay_req),
      .replay_ctx_o    (replay_ctx),
      .replay_fault_o  (replay_fault),
      .replay_walk_o   (replay_walk),
      .record_tag_i    (s2_req_q.tag),
      .record_o        (record)
  );

  assign drained_o = !s1_valid && !s2_valid_q;
  assign busy_o    = inflight_q != '0 || miss_busy;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT(l1_no_tag_reuse, accept |-> !inflight_q[req_i.tag])
  `PT_ASSERT(l1_no_accept_at_bump, epoch_bump_i |-> !accept)
  `PT_ASSERT(l1_answer_once, rsp_valid_d |-> inflight_q[rsp_d.tag])
  `PT_ASSERT_ONEHOT0(l1_one_hit, good_hit ? s2_hit : '0)
  `PT_ASSERT(l1_hit_valid, s2_valid_q |-> (s2_hit & ~entry_valid) == '0)
  `PT_ASSERT(l1_lost_not_written, fill_valid_i && fill_lost |-> !write_valid)
  `PT_ASSERT(l1_fill_id_range, fill_valid_i |-> int'(fill_i.id) < L1_MISSES)
  `PT_ASSERT(l1_put_not_answered, put_valid |-> !(rsp_valid_d && rsp_d.tag == s2_req_q.tag))
  `PT_ASSERT(l1_put_or_done, s2_valid_q |-> put_valid != s2_done)
  `PT_ASSERT(l1_owner_check,
             answer_valid |-> direct_answer == (fill_i.result == RES_FAULT || !fill_must_walk))
  `PT_ASSERT(l1_alloc_misses, alloc_valid |-> put_wait_fill && !join_valid)
  `PT_ASSERT(l1_gone_no_entry_fault, s2_done && s2_gone_q && !no_lookup |-> !hit_page_fault)
  `PT_ASSERT_KNOWN(l1_rsp_valid_known, rsp_valid_o)
  `PT_ASSERT_KNOWN(l1_ready_known, req_ready_o)
  `PT_ASSERT(l1_rsp_known, rsp_valid_o |-> !$isunknown(rsp_o))

endmodule
