// =============================================================================
// pt_l2tlb_purge.sv : L2 purge probes, sweeps and flop clears
// =============================================================================

`include "pt_assert.svh"

module pt_l2tlb_purge
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_l2tlb_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which lint reads as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Agent
    input  logic                       purge_valid_i,
    output logic                       purge_ready_o,
    input  pt_purge_t                  purge_i,
    output logic      [AGENT_FIFO-1:0] purge_done_o,

    // Steps into S1
    output logic      op_valid_o,
    output pt_l2_op_t op_o,
    input  logic      op_grant_i,

    // Compare state for S3
    output pt_l2_probe_t [  PROBE_CTX-1:0] probe_o,
    output pt_l2_sweep_t [SWEEP_SLOTS-1:0] sweep_o,

    // Last step leaving S4
    input logic                   probe_last_i,
    input logic                   probe_ctx_i,
    input logic [SWEEP_SLOTS-1:0] sweep_last_i,

    // Flop-wide clears
    output logic               all_clear_o,
    output logic               s_clear_o,
    output logic               gpa_clear_o,
    output logic [GHASH_W-1:0] gpa_hash_first_o,
    output logic [GHASH_W-1:0] gpa_hash_last_o,
    output logic               frag_clear_o,
    output logic               frag_scope_vs_o,
    output logic               frag_keep_global_o
);

  localparam int unsigned STEP_W = SET_W;
  localparam int unsigned PAGES_W = 10;
  localparam int unsigned SLOT_IX_W = SWEEP_SLOTS > 1 ? $clog2(SWEEP_SLOTS) : 1;

  typedef enum logic [1:0] {
    ROUTE_CLEAR = 2'd0,
    ROUTE_ADDR  = 2'd1,
    ROUTE_SWEEP = 2'd2
  } route_e;

  route_e                  route;
  logic                    accept;
  logic   [AGENT_FIFO-1:0] done_d;
  logic   [AGENT_FIFO-1:0] done_q;

  // ---------------------------------------------------------------------------
  // Routing
  // ---------------------------------------------------------------------------
  // ALL in scope S or with every, and GPA, are flop clears. ASID, VMID and ALL
  // in scope VS need the context held in the RAMs, so they are swept.
  always_comb begin
    unique case (purge_i.action.kind)
      SD_ADDR: route = ROUTE_ADDR;
      SD_GPA:  route = ROUTE_CLEAR;
      SD_ALL:  route = purge_i.action.every || !purge_i.action.scope_vs ? ROUTE_CLEAR : ROUTE_SWEEP;
      default: route = ROUTE_SWEEP;
    endcase
  end

  logic                 slot_free;
  logic [PROBE_CTX-1:0] addr_busy_q;
  logic                 accept_ptr_q;

  always_comb begin
    unique case (route)
      ROUTE_ADDR:  purge_ready_o = !addr_busy_q[accept_ptr_q];
      ROUTE_SWEEP: purge_ready_o = slot_free;
      default:     purge_ready_o = 1'b1;
    endcase
  end

  assign accept = purge_valid_i && purge_ready_o;

  // ---------------------------------------------------------------------------
  // Flop clear stage
  // ---------------------------------------------------------------------------
  // The clear kinds and the GPA hashes are decoded in the cycle of acceptance
  // and applied from plain registers in the next, because every valid flop of
  // the slice waits on them.
  logic                     clear_accept;
  logic                     clear_done_q;
  logic [       PTAG_W-1:0] clear_tag_q;
  logic                     all_clear_q;
  logic                     s_clear_q;
  logic                     gpa_clear_q;
  logic                     frag_clear_q;
  logic                     frag_scope_vs_q;
  logic                     frag_keep_global_q;
  logic [      GHASH_W-1:0] gpa_hash_first_q;
  logic [      GHASH_W-1:0] gpa_hash_last_q;
  logic [        VPN_W-1:0] gpa_vpn;
  logic [VPN_W-MID_LSB-1:0] gpa_first_frame;
  logic [VPN_W-MID_LSB-1:0] gpa_next_frame;
  logic [        MID_LSB:0] gpa_low_sum;
  logic [      GHASH_W-1:0] gpa_hash_first;
  logic [      GHASH_W-1:0] gpa_hash_next;

  assign clear_accept = accept && route != ROUTE_SWEEP;

  // The last frame is the first one or the next, as a GPA range is at most 2 MiB.
  // Only the tag bits of the address take part.
  assign gpa_vpn = purge_i.action.vpn[VPN_W-1:0];
  assign gpa_low_sum     = (MID_LSB + 1)'(gpa_vpn[MID_LSB-1:0])
                           + (MID_LSB + 1)'(purge_i.action.pages - 1'b1);
  assign gpa_first_frame = gpa_vpn[VPN_W-1:MID_LSB];
  assign gpa_next_frame = gpa_first_frame + 1'b1;
  assign gpa_hash_first = pt_ghash(FULL_VPN_W'({gpa_first_frame, MID_LSB'(0)}));
  assign gpa_hash_next = pt_ghash(FULL_VPN_W'({gpa_next_frame, MID_LSB'(0)}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_done_q       <= 1'b0;
      clear_tag_q        <= '0;
      all_clear_q        <= 1'b0;
      s_clear_q          <= 1'b0;
      gpa_clear_q        <= 1'b0;
      frag_clear_q       <= 1'b0;
      frag_scope_vs_q    <= 1'b0;
      frag_keep_global_q <= 1'b0;
      gpa_hash_first_q   <= '0;
      gpa_hash_last_q    <= '0;
    end else begin
      clear_done_q <= accept && route == ROUTE_CLEAR;
      all_clear_q  <= clear_accept && purge_i.action.kind == SD_ALL && purge_i.action.every;
      s_clear_q    <= clear_accept && purge_i.action.kind == SD_ALL && !purge_i.action.every;
      gpa_clear_q  <= clear_accept && purge_i.action.kind == SD_GPA;
      frag_clear_q <= clear_accept && purge_i.action.kind == SD_ADDR;
      if (accept) begin
        clear_tag_q        <= purge_i.tag;
        frag_scope_vs_q    <= purge_i.action.scope_vs;
        frag_keep_global_q <= purge_i.action.use_asid;
        gpa_hash_first_q   <= gpa_hash_first;
        gpa_hash_last_q    <= gpa_low_sum[MID_LSB] ? gpa_hash_next : gpa_hash_first;
      end
    end
  end

  assign all_clear_o        = all_clear_q;
  assign s_clear_o          = s_clear_q;
  assign gpa_clear_o        = gpa_clear_q;
  assign frag_clear_o       = frag_clear_q;
  assign frag_scope_vs_o    = frag_scope_vs_q;
  assign frag_keep_global_o = frag_keep_global_q;
  assign gpa_hash_first_o   = gpa_hash_first_q;
  assign gpa_hash_last_o    = gpa_hash_last_q;

  // ---------------------------------------------------------------------------
  // Address probes
  // ---------------------------------------------------------------------------
  // Two actions are held, so one is prepared while the other issues its steps.
  // The cycle after acceptance prepares the tags and the last frames. Steps
  // then issue one set per grant, back to back across actions, and an action
  // is done when its last step leaves S4. Actions issue and retire in order.
  logic         [    PROBE_CTX-1:0] addr_ready_d;
  logic         [    PROBE_CTX-1:0] addr_ready_q;
  logic         [       PTAG_W-1:0] addr_tag_q        [PROBE_CTX];
  pt_action_t                       addr_action_q     [PROBE_CTX];
  pt_l2_probe_t [    PROBE_CTX-1:0] probe_q;
  logic                             issue_ptr_d;
  logic                             issue_ptr_q;
  logic                             addr_issue_q;
  logic                             prep_valid_q;
  logic                             prep_ptr_q;
  logic                             addr_issue;
  logic         [       STEP_W-1:0] addr_step_q;
  logic         [         STEP_W:0] addr_pos;
  logic                             addr_step_last;
  logic                             addr_grant;
  logic         [        VPN_W-1:0] prep_vpn;
  logic         [      PAGES_W-1:0] prep_pages_m1;
  logic         [        MID_LSB:0] prep_mid_sum;
  logic         [        BIG_LSB:0] prep_big_sum;
  logic         [VPN_W-MID_LSB-1:0] prep_mid_last;
  logic         [VPN_W-BIG_LSB-1:0] prep_big_last;
  logic         [        SET_W-1:0] issue_base_q;
  logic         [       STEP_W-1:0] issue_last_q;
  logic         [      PAGES_W-1:0] issue_pages_q;
  logic         [     SP_SET_W-1:0] issue_mid_first_q;
  logic         [     SP_SET_W-1:0] issue_mid_last_q;
  logic         [     SP_SET_W-1:0] issue_big_first_q;
  logic         [     SP_SET_W-1:0] issue_big_last_q;

  assign prep_vpn = addr_action_q[prep_ptr_q].vpn[VPN_W-1:0];
  assign prep_pages_m1 = addr_action_q[prep_ptr_q].pages - 1'b1;
  assign prep_mid_sum = (MID_LSB + 1)'(prep_vpn[MID_LSB-1:0]) + (MID_LSB + 1)'(prep_pages_m1);
  assign prep_big_sum = (BIG_LSB + 1)'(prep_vpn[BIG_LSB-1:0]) + (BIG_LSB + 1)'(prep_pages_m1);
  // The next frame is formed beside the carry and picked by it, which keeps
  // the frame incrementer off the end of the carry chain
  assign prep_mid_last = prep_mid_sum[MID_LSB] ? prep_vpn[VPN_W-1:MID_LSB] + 1'b1
                                               : prep_vpn[VPN_W-1:MID_LSB];
  assign prep_big_last = prep_big_sum[BIG_LSB] ? prep_vpn[VPN_W-1:BIG_LSB] + 1'b1
                                               : prep_vpn[VPN_W-1:BIG_LSB];
  assign addr_issue = addr_issue_q;
  assign addr_pos = (STEP_W + 1)'(issue_base_q) + (STEP_W + 1)'(addr_step_q);

  // Index of the last step, min(pages, 256) - 1
  function automatic logic [STEP_W-1:0] last_step(input logic [PAGES_W-1:0] pages_m1);
    return pages_m1 >= PAGES_W'(L2_SETS - 1) ? '1 : STEP_W'(pages_m1);
  endfunction

  // The ready bit and the fields of the issuing action are kept in registers
  // of their own, which keeps the pointer's muxes off the S1 grant and the step
  always_comb begin
    addr_ready_d = addr_ready_q;
    issue_ptr_d  = issue_ptr_q;
    if (prep_valid_q) begin
      addr_ready_d[prep_ptr_q] = 1'b1;
    end
    if (addr_grant && addr_step_last) begin
      addr_ready_d[issue_ptr_q] = 1'b0;
      issue_ptr_d               = !issue_ptr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_busy_q       <= '0;
      addr_ready_q      <= '0;
      accept_ptr_q      <= 1'b0;
      issue_ptr_q       <= 1'b0;
      addr_issue_q      <= 1'b0;
      issue_base_q      <= '0;
      issue_last_q      <= '0;
      issue_pages_q     <= '0;
      issue_mid_first_q <= '0;
      issue_mid_last_q  <= '0;
      issue_big_first_q <= '0;
      issue_big_last_q  <= '0;
      prep_valid_q      <= 1'b0;
      prep_ptr_q        <= 1'b0;
      addr_step_q       <= '0;
      probe_q           <= '0;
      for (int unsigned i = 0; i < PROBE_CTX; i++) begin
        addr_tag_q[i]    <= '0;
        addr_action_q[i] <= '0;
      end
    end else begin
      prep_valid_q <= accept && route == ROUTE_ADDR;
      if (accept && route == ROUTE_ADDR) begin
        addr_busy_q[accept_ptr_q]   <= 1'b1;
        addr_tag_q[accept_ptr_q]    <= purge_i.tag;
        addr_action_q[accept_ptr_q] <= purge_i.action;
        prep_ptr_q                  <= accept_ptr_q;
        accept_ptr_q                <= !accept_ptr_q;
      end

      addr_ready_q <= addr_ready_d;
      issue_ptr_q  <= issue_ptr_d;
      addr_issue_q <= addr_ready_d[issue_ptr_d];

      // Issuing fields: the action being prepared if it issues next, else the
      // other action when the pointer moves. An action not yet prepared then
      // loads again when it is.
      if (prep_valid_q && prep_ptr_q == issue_ptr_d) begin
        issue_base_q      <= prep_vpn[SET_W-1:0];
        issue_last_q      <= last_step(prep_pages_m1);
        issue_pages_q     <= addr_action_q[prep_ptr_q].pages;
        issue_mid_first_q <= prep_vpn[MID_LSB+:SP_SET_W];
        issue_mid_last_q  <= prep_mid_last[SP_SET_W-1:0];
        issue_big_first_q <= prep_vpn[BIG_LSB+:SP_SET_W];
        issue_big_last_q  <= prep_big_last[SP_SET_W-1:0];
      end else if (addr_grant && addr_step_last) begin
        issue_base_q      <= addr_action_q[!issue_ptr_q].vpn[SET_W-1:0];
        issue_last_q      <= last_step(addr_action_q[!issue_ptr_q].pages - 1'b1);
        issue_pages_q     <= addr_action_q[!issue_ptr_q].pages;
        issue_mid_first_q <= probe_q[!issue_ptr_q].mid_first[SP_SET_W-1:0];
        issue_mid_last_q  <= probe_q[!issue_ptr_q].mid_last[SP_SET_W-1:0];
        issue_big_first_q <= probe_q[!issue_ptr_q].big_first[SP_SET_W-1:0];
        issue_big_last_q  <= probe_q[!issue_ptr_q].big_last[SP_SET_W-1:0];
      end

      if (prep_valid_q) begin
        probe_q[prep_ptr_q].scope_vs  <= addr_action_q[prep_ptr_q].scope_vs;
        probe_q[prep_ptr_q].use_asid  <= addr_action_q[prep_ptr_q].use_asid;
        probe_q[prep_ptr_q].asid      <= addr_action_q[prep_ptr_q].asid;
        probe_q[prep_ptr_q].vmid      <= addr_action_q[prep_ptr_q].vmid;
        probe_q[prep_ptr_q].tag_base  <= prep_vpn[VPN_W-1:SET_W];
        probe_q[prep_ptr_q].tag_next  <= prep_vpn[VPN_W-1:SET_W] + 1'b1;
        probe_q[prep_ptr_q].tag_after <= prep_vpn[VPN_W-1:SET_W] + ETAG_W'(2);
        probe_q[prep_ptr_q].mid_first <= prep_vpn[VPN_W-1:MID_LSB];
        probe_q[prep_ptr_q].mid_last  <= prep_mid_last;
        probe_q[prep_ptr_q].big_first <= prep_vpn[VPN_W-1:BIG_LSB];
        probe_q[prep_ptr_q].big_last  <= prep_big_last;
      end

      if (addr_grant) begin
        addr_step_q <= addr_step_q + 1'b1;
        if (addr_step_last) begin
          addr_step_q <= '0;
        end
      end

      if (probe_last_i) begin
        addr_busy_q[probe_ctx_i] <= 1'b0;
      end
    end
  end

  // min(pages, 256) steps; a step also covers the page 256 above when in range
  assign addr_step_last = addr_step_q == issue_last_q;

  // ---------------------------------------------------------------------------
  // Sweep slots
  // ---------------------------------------------------------------------------
  // The sweep walks the sets round and round while any slot is held. A slot
  // joins at the next step and is done once 256 steps have issued for it, so
  // actions that arrive during a sweep share it instead of waiting for the
  // next one. The superpage sets come up in 64 of any 256 steps.
  localparam int unsigned LEFT_W = SET_W + 1;

  pt_l2_sweep_t [SWEEP_SLOTS-1:0] slot_q;
  logic         [     LEFT_W-1:0] slot_left_q    [SWEEP_SLOTS];
  logic         [     PTAG_W-1:0] slot_tag_q     [SWEEP_SLOTS];
  logic         [SWEEP_SLOTS-1:0] slot_valid;
  logic         [SWEEP_SLOTS-1:0] slot_issuing;
  logic         [SWEEP_SLOTS-1:0] slot_last_step;
  logic         [  SLOT_IX_W-1:0] free_slot;
  logic         [     STEP_W-1:0] sweep_step_q;
  logic                           sweep_issue;
  logic                           sweep_grant;

  always_comb begin
    free_slot = '0;
    for (int unsigned i = 0; i < SWEEP_SLOTS; i++) begin
      slot_valid[i]     = slot_q[i].valid;
      slot_issuing[i]   = slot_q[i].valid && slot_left_q[i] != '0;
      slot_last_step[i] = slot_q[i].valid && slot_left_q[i] == LEFT_W'(1);
    end
    for (int i = SWEEP_SLOTS - 1; i >= 0; i--) begin
      if (!slot_valid[i]) begin
        free_slot = SLOT_IX_W'(i);
      end
    end
  end

  assign slot_free   = slot_valid != '1;
  assign sweep_issue = slot_issuing != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q       <= '0;
      sweep_step_q <= '0;
      for (int unsigned i = 0; i < SWEEP_SLOTS; i++) begin
        slot_left_q[i] <= '0;
        slot_tag_q[i]  <= '0;
      end
    end else begin
      if (sweep_grant) begin
        sweep_step_q <= sweep_step_q + 1'b1;
      end
      for (int unsigned i = 0; i < SWEEP_SLOTS; i++) begin
        if (sweep_grant && slot_issuing[i]) begin
          slot_left_q[i] <= slot_left_q[i] - 1'b1;
        end
        if (sweep_last_i[i]) begin
          slot_q[i].valid <= 1'b0;
        end
      end
      if (accept && route == ROUTE_SWEEP) begin
        slot_q[free_slot].valid    <= 1'b1;
        slot_q[free_slot].kind     <= purge_i.action.kind;
        slot_q[free_slot].scope_vs <= purge_i.action.scope_vs;
        slot_q[free_slot].asid     <= purge_i.action.asid;
        slot_q[free_slot].vmid     <= purge_i.action.vmid;
        slot_left_q[free_slot]     <= LEFT_W'(L2_SETS);
        slot_tag_q[free_slot]      <= purge_i.tag;
      end
    end
  end

  assign sweep_o = slot_q;

  // ---------------------------------------------------------------------------
  // Step selection
  // ---------------------------------------------------------------------------
  // Probes and sweep steps alternate when both wait, so an ADDR action is not
  // held behind a 256-step sweep.
  logic prefer_sweep_q;
  logic pick_sweep;

  assign pick_sweep  = sweep_issue && (!addr_issue || prefer_sweep_q);
  assign op_valid_o  = addr_issue || sweep_issue;
  assign addr_grant  = op_grant_i && !pick_sweep;
  assign sweep_grant = op_grant_i && pick_sweep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_sweep_q <= 1'b0;
    end else if (op_grant_i) begin
      prefer_sweep_q <= !pick_sweep;
    end
  end

  always_comb begin
    op_o = '0;
    if (pick_sweep) begin
      op_o.kind       = OP_SWEEP;
      op_o.set        = sweep_step_q;
      op_o.mid_set    = sweep_step_q[SP_SET_W-1:0];
      op_o.big_set    = sweep_step_q[SP_SET_W-1:0];
      op_o.sp_enable  = sweep_step_q < STEP_W'(L2_SP_SETS);
      op_o.sweep_last = slot_last_step;
    end else begin
      op_o.kind = OP_PROBE;
      op_o.set = addr_pos[SET_W-1:0];
      op_o.probe_carry = addr_pos[SET_W];
      op_o.probe_second = PAGES_W'(addr_step_q) + PAGES_W'(L2_SETS) < issue_pages_q;
      op_o.probe_ctx = issue_ptr_q;
      op_o.mid_set = addr_step_q != '0 ? issue_mid_last_q : issue_mid_first_q;
      op_o.big_set = addr_step_q != '0 ? issue_big_last_q : issue_big_first_q;
      op_o.sp_enable = 1'b1;
      op_o.last = addr_step_last;
    end
  end

  assign probe_o = probe_q;

  // ---------------------------------------------------------------------------
  // Done pulses
  // ---------------------------------------------------------------------------
  always_comb begin
    done_d = '0;
    if (clear_done_q) begin
      done_d[clear_tag_q] = 1'b1;
    end
    if (probe_last_i) begin
      done_d[addr_tag_q[probe_ctx_i]] = 1'b1;
    end
    for (int unsigned i = 0; i < SWEEP_SLOTS; i++) begin
      if (sweep_last_i[i]) begin
        done_d[slot_tag_q[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= done_d;
    end
  end

  assign purge_done_o = done_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `PT_ASSERT(purge_grant_valid, op_grant_i |-> op_valid_o)
  `PT_ASSERT(purge_issue_ready, addr_issue_q == addr_ready_q[issue_ptr_q])
  `PT_ASSERT(purge_prep_idle, prep_valid_q |-> !addr_ready_q[prep_ptr_q])
  logic issue_fields_ok;
  assign issue_fields_ok = issue_base_q == addr_action_q[issue_ptr_q].vpn[SET_W-1:0]
                           && issue_last_q == last_step(
      addr_action_q[issue_ptr_q].pages - 1'b1
  ) && issue_pages_q == addr_action_q[issue_ptr_q].pages &&
      issue_mid_first_q == probe_q[issue_ptr_q].mid_first[SP_SET_W-1:0] &&
      issue_mid_last_q == probe_q[issue_ptr_q].mid_last[SP_SET_W-1:0] &&
      issue_big_first_q == probe_q[issue_ptr_q].big_first[SP_SET_W-1:0] &&
      issue_big_last_q == probe_q[issue_ptr_q].big_last[SP_SET_W-1:0];

  `PT_ASSERT(purge_issue_fields, addr_issue_q |-> issue_fields_ok)
  `PT_ASSERT(purge_probe_last_busy,
             probe_last_i |-> addr_busy_q[probe_ctx_i] && !addr_ready_q[probe_ctx_i])
  `PT_ASSERT(purge_sweep_last_held, (sweep_last_i & ~slot_valid) == '0)

  logic addr_pages_ok;
  assign addr_pages_ok = purge_i.action.pages != '0 && purge_i.action.pages <= PAGES_W'(MAX_PAGES);

  `PT_ASSERT(purge_addr_pages, accept && route == ROUTE_ADDR |-> addr_pages_ok)

  // The NATIVE build receives GPA, VMID and VS-scope actions already rewritten
  if (!HYP) begin : g_native_kinds
    logic native_kind;
    assign native_kind = !(purge_i.action.kind inside {SD_GPA, SD_VMID}) && !purge_i.action.scope_vs;
    `PT_ASSERT(purge_native_kinds, accept |-> native_kind)
  end

  `PT_ASSERT(purge_slot_free, accept && route == ROUTE_SWEEP |-> !slot_valid[free_slot])
  `PT_ASSERT_KNOWN(purge_ready_known, purge_ready_o)

endmodule
