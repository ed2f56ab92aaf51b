// =============================================================================
// pt_walker_step.sv : next action of a walk after one step
// =============================================================================

`include "pt_assert.svh"

module pt_walker_step
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_walker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The NATIVE build reads no G-stage field of the slot
    // verilator lint_off UNUSEDSIGNAL
    input pt_wslot_t            slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [XLEN-1:0] data_i,
    input pt_wchk_t             chk_i,

    // Walk-cache hits of the step's lookup
    input logic              vs_hit_i,
    input logic [ LVL_W-1:0] vs_level_i,
    input logic              vs_glb_i,
    input logic [ PPN_W-1:0] vs_ppn_i,
    input logic [LEVELS-1:0] vs_level_hit_i,
    // G-stage and nested hits, unread in the NATIVE build
    // verilator lint_off UNUSEDSIGNAL
    input logic              g_hit_i,
    input logic [ LVL_W-1:0] g_level_i,
    input logic [ PPN_W-1:0] g_ppn_i,
    input logic [LEVELS-1:0] g_level_hit_i,
    input logic              nest_hit_i,
    input logic [ LVL_W-1:0] nest_level_i,
    input logic              nest_glb_i,
    input logic [ PPN_W-1:0] nest_gppn_i,
    input logic [ PPN_W-1:0] nest_hppn_i,
    input logic [LEVELS-1:0] nest_level_hit_i,
    // verilator lint_on UNUSEDSIGNAL

    // Next state
    output pt_wslot_t slot_o,
    output logic      issue_o,
    output logic      pass_o,
    output logic      done_o,
    output logic      restart_o,
    output pt_fill_t  result_o,

    // Walk-cache fill
    output logic         fill_vs_o,
    output logic         fill_g_o,
    output logic         fill_nest_o,
    output pt_pwc_fill_t fill_o
);

  // Only part of the request and context decides the next step
  // verilator lint_off UNUSEDSIGNAL
  pt_walk_req_t             req;
  pt_wctx_t                 ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic         [PPN_W-1:0] pte_ppn;
  logic         [LVL_W-1:0] vs_top;
  logic                     store;
  logic                     virt;

  assign req     = slot_i.req;
  assign ctx     = slot_i.req.ctx;
  assign pte_ppn = data_i[PTE_PPN+:PPN_W];
  assign vs_top  = pt_top_level(ctx.s_mode);
  assign store   = req.access == ACC_STORE;
  assign virt    = HYP && ctx.virt;

  // ===========================================================================
  // Fault result and fill fields common to every step
  // ===========================================================================
  pt_fill_t     fault_result;
  pt_pwc_fill_t fill_base;

  always_comb begin
    fault_result                = '0;
    fault_result.id             = req.id;
    fault_result.result         = RES_FAULT;
    fault_result.fault.kind     = chk_i.kind;
    fault_result.fault.dep      = chk_i.dep;
    fault_result.fault.implicit = chk_i.implicit;
    fault_result.fault.gpa      = chk_i.gpa;
    fault_result.fault.access   = req.access;
    fault_result.fault.priv_u   = req.priv_u;
    fault_result.fault.hlvx     = req.hlvx;

    fill_base                   = '0;
    fill_base.virt              = virt;
    fill_base.s_mode            = ctx.s_mode;
    fill_base.g_mode            = ctx.g_mode;
    fill_base.vmid              = ctx.vmid;
    fill_base.asid              = ctx.asid;
    fill_base.s_root            = ctx.s_root;
    fill_base.g_root            = G_ROOT_W'(ctx.g_root >> 2);
    fill_base.vpn               = req.vpn[VPN_W-1:0];
  end

  // ===========================================================================
  // VS-stage or single-stage step
  // ===========================================================================
  // The slot state after the step's VS-stage work, and what comes next: the
  // next table (vs_table), an A/D update of the leaf (vs_ad), the leaf
  // checked and updated or a Bare stage (vs_leaf), or a restart. A fault
  // leaves the slot as it was and fills nothing.
  pt_wslot_t    vs_nxt;
  logic         vs_table;
  logic         vs_ad;
  logic         vs_leaf;
  logic         vs_restart;
  logic         vs_fill;
  pt_pwc_fill_t vs_fill_data;

  always_comb begin
    logic [LVL_W-1:0] level;

    vs_nxt       = slot_i;
    vs_table     = 1'b0;
    vs_ad        = 1'b0;
    vs_leaf      = 1'b0;
    vs_restart   = 1'b0;
    vs_fill      = 1'b0;
    vs_fill_data = fill_base;
    level        = '0;

    if (!chk_i.fault) begin
      unique case (slot_i.phase)
        PH_LOOK: begin
          vs_nxt.glb = 1'b0;
          if (ctx.s_mode == MODE_BARE) begin
            vs_leaf = 1'b1;
          end else begin
            if (vs_hit_i) begin
              level         = vs_level_i - 1'b1;
              vs_nxt.vs_ppn = vs_ppn_i;
              vs_nxt.glb    = vs_glb_i;
            end else begin
              level         = vs_top;
              vs_nxt.vs_ppn = ctx.s_root;
            end
            vs_nxt.vs_level = level;
            vs_table        = 1'b1;
          end
        end

        PH_VS_PTE: begin
          vs_nxt.glb = slot_i.glb || data_i[PTE_G];
          if (!chk_i.leaf) begin
            vs_fill            = !vs_level_hit_i[slot_i.vs_level];
            vs_fill_data.glb   = vs_nxt.glb;
            vs_fill_data.level = slot_i.vs_level;
            vs_fill_data.ppn   = pte_ppn;
            vs_nxt.vs_level    = slot_i.vs_level - 1'b1;
            vs_nxt.vs_ppn      = pte_ppn;
            vs_table           = 1'b1;
          end else begin
            vs_nxt.vs_pte = data_i;
            vs_ad         = chk_i.need_ad;
            vs_leaf       = !chk_i.need_ad;
          end
        end

        // A failed AtomicCompare restarts the walk
        PH_VS_AD: begin
          if (chk_i.cmp_ok) begin
            vs_nxt.vs_pte = slot_i.vs_pte | pt_ad_bits(store);
            vs_leaf       = 1'b1;
          end else begin
            vs_restart = 1'b1;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // The leaf result is built from the slot and the read data alone. The
  // walk-cache hits change only the table fields of a PH_LOOK step, which
  // never finishes a paged walk, and keeping them out removes their late
  // paths to the result registers.
  pt_wslot_t leaf_state;

  always_comb begin
    leaf_state        = slot_i;
    leaf_state.vs_pte = vs_nxt.vs_pte;
    if (slot_i.phase == PH_LOOK) begin
      leaf_state.glb = 1'b0;
    end else if (slot_i.phase == PH_VS_PTE) begin
      leaf_state.glb = slot_i.glb || data_i[PTE_G];
    end else begin
      leaf_state.glb = slot_i.glb;
    end
  end

  // ===========================================================================
  // Single-stage leaf result
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  function automatic pt_fill_t single_result(input pt_wslot_t slot);
    pt_fill_t             res;
    logic                 bare;
    logic     [LVL_W-1:0] size_lvl;
    logic     [PPN_W-1:0] keep;
    logic     [PPN_W-1:0] ppn;

    bare            = slot.req.ctx.s_mode == MODE_BARE;
    size_lvl        = bare ? '0 : slot.vs_level;
    keep            = pt_low_mask(size_lvl);
    ppn             = bare ? slot.req.vpn[PPN_W-1:0] : slot.vs_pte[PTE_PPN+:PPN_W];

    res             = '0;
    res.id          = slot.req.id;
    res.result      = RES_LEAF;
    res.entry.vpn   = slot.req.vpn[VPN_W-1:0] & ~VPN_W'(keep);
    res.entry.size  = pt_level_size(size_lvl);
    res.entry.asid  = slot.req.ctx.asid;
    res.entry.vmid  = slot.req.ctx.vmid;
    res.entry.glb   = slot.glb;
    res.entry.ppn   = ppn & ~keep;
    res.entry.perm  = '1;
    res.entry.gperm = '1;
    if (bare) begin
      res.entry.perm.u = slot.req.priv_u;
    end else begin
      res.entry.perm.r = slot.vs_pte[PTE_R];
      res.entry.perm.w = slot.vs_pte[PTE_W];
      res.entry.perm.x = slot.vs_pte[PTE_X];
      res.entry.perm.u = slot.vs_pte[PTE_U];
      res.entry.perm.d = slot.vs_pte[PTE_D];
    end
    return res;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Single-stage next action
  // ===========================================================================
  pt_wslot_t one_slot;
  logic      one_issue;
  logic      one_pass;
  logic      one_done;
  pt_fill_t  one_result;

  always_comb begin
    one_slot   = vs_nxt;
    one_issue  = 1'b0;
    one_pass   = 1'b0;
    one_done   = 1'b0;
    one_result = fault_result;

    if (chk_i.fault) begin
      one_done = 1'b1;
    end else if (vs_table) begin
      one_slot.vs_pte_pa = pt_pte_addr(vs_nxt.vs_ppn, pt_vs_index(req.vpn, vs_nxt.vs_level));
      one_slot.phase     = PH_VS_PTE;
      one_issue          = 1'b1;
    end else if (vs_ad) begin
      one_slot.phase = PH_VS_AD;
      one_issue      = 1'b1;
    end else if (vs_leaf) begin
      one_done   = 1'b1;
      one_result = single_result(leaf_state);
    end else if (vs_restart) begin
      one_slot.phase = PH_LOOK;
      one_pass       = 1'b1;
    end

    if (one_done) begin
      one_slot.phase = PH_DONE;
    end
  end

  // ===========================================================================
  // Two-stage steps, HYP build only
  // ===========================================================================
  if (HYP) begin : g_two_stage
    logic      [LVL_W-1:0] g_top;
    pt_wslot_t             guest_leaf;

    assign g_top = pt_top_level(ctx.g_mode);

    // The G-stage leaf as updated by this step. The G level counts only for
    // a paged G stage, whose leaf comes from a PH_G_PTE or PH_G_AD step.
    always_comb begin
      guest_leaf = leaf_state;
      if (slot_i.phase == PH_G_PTE) begin
        guest_leaf.g_pte = data_i;
      end else if (slot_i.phase == PH_G_AD) begin
        guest_leaf.g_pte = slot_i.g_pte |
            pt_ad_bits(slot_i.gpur == GP_VSAD || (slot_i.gpur == GP_LEAF && store));
      end
    end

    // -------------------------------------------------------------------------
    // Two-stage leaf result
    // -------------------------------------------------------------------------
    // The guest page keeps every bit of the guest physical address, because
    // the guest hash covers them all
    // verilator lint_off UNUSEDSIGNAL
    function automatic pt_fill_t guest_result(input pt_wslot_t slot);
      pt_fill_t                res;
      logic                    vs_bare;
      logic                    g_bare;
      logic     [   LVL_W-1:0] vs_lvl;
      logic     [   LVL_W-1:0] g_lvl;
      logic     [   LVL_W-1:0] size_lvl;
      logic     [GADDR_W-13:0] gppn;
      logic     [   PPN_W-1:0] hppn;
      logic     [   PPN_W-1:0] keep;

      vs_bare = slot.req.ctx.s_mode == MODE_BARE;
      g_bare  = slot.req.ctx.g_mode == MODE_BARE;
      vs_lvl  = slot.vs_level;
      g_lvl   = slot.g_level;

      // Guest page of the walk, then its host page
      if (vs_bare) begin
        gppn = slot.req.vpn[GADDR_W-13:0];
      end else begin
        gppn = (GADDR_W - 12)
            '(pt_leaf_gppn(slot.vs_pte[PTE_PPN+:PPN_W], slot.req.vpn[PPN_W-1:0], vs_lvl));
      end
      if (g_bare) begin
        hppn = PPN_W'(gppn);
      end else begin
        keep = pt_low_mask(g_lvl);
        hppn = (slot.g_pte[PTE_PPN+:PPN_W] & ~keep) | (PPN_W'(gppn) & keep);
      end

      if (vs_bare && g_bare) begin
        size_lvl = '0;
      end else if (vs_bare) begin
        size_lvl = g_lvl;
      end else if (g_bare || vs_lvl < g_lvl) begin
        size_lvl = vs_lvl;
      end else begin
        size_lvl = g_lvl;
      end
      keep              = pt_low_mask(size_lvl);

      res               = '0;
      res.id            = slot.req.id;
      res.result        = RES_LEAF;
      res.entry.vpn     = slot.req.vpn[VPN_W-1:0] & ~VPN_W'(keep);
      res.entry.size    = pt_level_size(size_lvl);
      res.entry.asid    = slot.req.ctx.asid;
      res.entry.vmid    = slot.req.ctx.vmid;
      res.entry.glb     = vs_bare ? 1'b1 : slot.glb;
      res.entry.virt    = 1'b1;
      res.entry.vs_bare = vs_bare;
      res.entry.ppn     = hppn & ~keep;
      res.entry.frag    = !vs_bare && vs_lvl > size_lvl;
      // Every GPA action removes an entry whose G-stage page is larger than
      // the entry. A G-stage page above 2 MiB is marked as well, because the
      // guest hash names only one 2 MiB frame of it.
      res.entry.gbig    = g_bare || g_lvl > LVL_W'(1) || g_lvl > size_lvl;
      res.entry.ghash   = pt_ghash(FULL_VPN_W'(gppn));
      res.entry.perm    = '1;
      res.entry.gperm   = '1;
      // A guest's Bare VS stage has no permissions to check, so they stay set
      if (!vs_bare) begin
        res.entry.perm.r = slot.vs_pte[PTE_R];
        res.entry.perm.w = slot.vs_pte[PTE_W];
        res.entry.perm.x = slot.vs_pte[PTE_X];
        res.entry.perm.u = slot.vs_pte[PTE_U];
        res.entry.perm.d = slot.vs_pte[PTE_D];
      end
      if (!g_bare) begin
        res.entry.gperm.r = slot.g_pte[PTE_R];
        res.entry.gperm.w = slot.g_pte[PTE_W];
        res.entry.gperm.x = slot.g_pte[PTE_X];
        res.entry.gperm.d = slot.g_pte[PTE_D];
      end
      return res;
    endfunction
    // verilator lint_on UNUSEDSIGNAL

    // -------------------------------------------------------------------------
    // Next action of a guest walk
    // -------------------------------------------------------------------------
    always_comb begin
      pt_wslot_t             nxt;
      logic      [PPN_W-1:0] host;
      logic      [LVL_W-1:0] level;
      logic                  g_start;
      logic                  g_done;

      nxt         = vs_nxt;
      issue_o     = 1'b0;
      pass_o      = 1'b0;
      done_o      = 1'b0;
      restart_o   = vs_restart;
      fill_vs_o   = vs_fill;
      fill_g_o    = 1'b0;
      fill_nest_o = 1'b0;
      fill_o      = vs_fill_data;
      fill_o.gppn = GPPN_W'(slot_i.g_gpa[GADDR_W-1:12]);
      result_o    = fault_result;
      g_start     = 1'b0;
      g_done      = 1'b0;
      host        = '0;
      level       = '0;

      if (!virt) begin
        nxt      = one_slot;
        issue_o  = one_issue;
        pass_o   = one_pass;
        done_o   = one_done;
        result_o = one_result;
      end else if (chk_i.fault) begin
        done_o = 1'b1;
      end else begin
        unique case (slot_i.phase)

          // -------------------------------------------------------------------
          // Walk start: deepest walk-cache hit, the nested one when it is as
          // deep as the VS one
          // -------------------------------------------------------------------
          PH_LOOK: begin
            if (ctx.s_mode == MODE_BARE) begin
              nxt.g_gpa = {req.vpn[GADDR_W-13:0], 12'h000};
              nxt.gpur  = GP_LEAF;
              nxt.phase = PH_GLOOK;
              pass_o    = 1'b1;
            end else if (nest_hit_i && (!vs_hit_i || nest_level_i <= vs_level_i)) begin
              level         = nest_level_i - 1'b1;
              nxt.vs_level  = level;
              nxt.vs_ppn    = nest_gppn_i;
              nxt.glb       = nest_glb_i;
              nxt.vs_pte_pa = pt_pte_addr(nest_hppn_i, pt_vs_index(req.vpn, level));
              nxt.phase     = PH_VS_PTE;
              issue_o       = 1'b1;
            end else begin
              nxt.g_gpa =
                  GADDR_W'(pt_pte_addr(vs_nxt.vs_ppn, pt_vs_index(req.vpn, vs_nxt.vs_level)));
              nxt.gpur = GP_TABLE;
              nxt.phase = PH_GLOOK;
              pass_o = 1'b1;
            end
          end

          PH_GLOOK: begin
            g_start = 1'b1;
          end

          // -------------------------------------------------------------------
          // VS-stage PTE and its A/D update
          // -------------------------------------------------------------------
          PH_VS_PTE: begin
            if (vs_table) begin
              nxt.g_gpa = GADDR_W'(pt_pte_addr(pte_ppn, pt_vs_index(req.vpn, vs_nxt.vs_level)));
              nxt.gpur  = GP_TABLE;
              // A Bare G stage would fill the nested cache in this step too
              if (ctx.g_mode == MODE_BARE) begin
                nxt.phase = PH_GLOOK;
                pass_o    = 1'b1;
              end else begin
                g_start = 1'b1;
              end
            end else if (vs_ad) begin
              nxt.g_gpa =
                  GADDR_W'(pt_pte_addr(slot_i.vs_ppn, pt_vs_index(req.vpn, slot_i.vs_level)));
              nxt.gpur = GP_VSAD;
              nxt.phase = PH_GLOOK;
              pass_o = 1'b1;
            end else begin
              nxt.g_gpa = GADDR_W'({
                pt_leaf_gppn(data_i[PTE_PPN+:PPN_W], req.vpn[PPN_W-1:0], slot_i.vs_level), 12'h000
              });
              nxt.gpur = GP_LEAF;
              g_start = 1'b1;
            end
          end

          PH_VS_AD: begin
            if (vs_leaf) begin
              nxt.g_gpa = GADDR_W'({
                pt_leaf_gppn(vs_nxt.vs_pte[PTE_PPN+:PPN_W], req.vpn[PPN_W-1:0], slot_i.vs_level),
                12'h000
              });
              nxt.gpur = GP_LEAF;
              nxt.phase = PH_GLOOK;
              pass_o = 1'b1;
            end
          end

          // -------------------------------------------------------------------
          // G-stage PTE and its A/D update
          // -------------------------------------------------------------------
          PH_G_PTE: begin
            if (!chk_i.leaf) begin
              fill_g_o     = !g_level_hit_i[slot_i.g_level];
              fill_o.level = slot_i.g_level;
              fill_o.hppn  = pte_ppn;
              level        = slot_i.g_level - 1'b1;
              nxt.g_level  = level;
              nxt.g_pte_pa = pt_pte_addr(pte_ppn, pt_g_index(slot_i.g_gpa, level, 1'b0));
              issue_o      = 1'b1;
            end else begin
              nxt.g_pte = data_i;
              if (chk_i.need_ad) begin
                nxt.phase = PH_G_AD;
                issue_o   = 1'b1;
              end else begin
                g_done = 1'b1;
              end
            end
          end

          PH_G_AD: begin
            if (chk_i.cmp_ok) begin
              nxt.g_pte = slot_i.g_pte |
                  pt_ad_bits(slot_i.gpur == GP_VSAD || (slot_i.gpur == GP_LEAF && store));
              g_done = 1'b1;
            end else begin
              restart_o = 1'b1;
            end
          end

          default: begin
          end
        endcase

        if (restart_o) begin
          nxt.phase = PH_LOOK;
          pass_o    = 1'b1;
        end

        // ---------------------------------------------------------------------
        // G-stage start
        // ---------------------------------------------------------------------
        // A VS-stage PTE starts its G-stage walk in the same step. S1 looked
        // up the G-stage cache with the guest address taken from the PTE, so
        // the walk skips a second pass. The width check of that address is
        // made here, as S1 checked the old one.
        if (g_start) begin
          if (slot_i.phase == PH_VS_PTE && pt_guest_width_bad(nxt.g_gpa, ctx.g_mode)) begin
            done_o                  = 1'b1;
            result_o.fault.kind     = FLT_GUEST;
            result_o.fault.dep      = nxt.gpur != GP_TABLE;
            result_o.fault.implicit = nxt.gpur != GP_LEAF;
            result_o.fault.gpa      = XLEN'(nxt.g_gpa);
          end else if (ctx.g_mode == MODE_BARE) begin
            nxt.g_level = '0;
            g_done      = 1'b1;
          end else begin
            level = g_hit_i ? g_level_i - 1'b1 : g_top;
            nxt.g_level = level;
            nxt.g_pte_pa = pt_pte_addr(g_hit_i ? g_ppn_i : ctx.g_root,
                                       pt_g_index(nxt.g_gpa, level, level == g_top));
            nxt.phase = PH_G_PTE;
            issue_o = 1'b1;
          end
        end

        // ---------------------------------------------------------------------
        // G-stage translation finished
        // ---------------------------------------------------------------------
        if (g_done) begin
          if (ctx.g_mode == MODE_BARE) begin
            host = PPN_W'(nxt.g_gpa[GADDR_W-1:12]);
          end else begin
            logic [PPN_W-1:0] keep;
            keep = pt_low_mask(nxt.g_level);
            host = (nxt.g_pte[PTE_PPN+:PPN_W] & ~keep) | (PPN_W'(nxt.g_gpa[GADDR_W-1:12]) & keep);
          end
          unique case (nxt.gpur)
            GP_TABLE: begin
              nxt.vs_pte_pa = PA_W'({host, nxt.g_gpa[11:0]});
              nxt.phase     = PH_VS_PTE;
              issue_o       = 1'b1;
              if (slot_i.vs_level != vs_top) begin
                fill_nest_o  = !nest_level_hit_i[slot_i.vs_level+1'b1];
                fill_o.glb   = slot_i.glb;
                fill_o.level = slot_i.vs_level + 1'b1;
                fill_o.ppn   = slot_i.vs_ppn;
                fill_o.hppn  = host;
              end
            end
            GP_VSAD: begin
              nxt.vs_pte_pa = PA_W'({host, nxt.g_gpa[11:0]});
              nxt.phase     = PH_VS_AD;
              issue_o       = 1'b1;
            end
            default: begin
              done_o   = 1'b1;
              result_o = guest_result(guest_leaf);
            end
          endcase
        end

        if (done_o) begin
          nxt.phase = PH_DONE;
        end
      end
      slot_o = nxt;
    end

    // -------------------------------------------------------------------------
    // NATIVE build: single stage only, and no G-stage state
    // -------------------------------------------------------------------------
  end else begin : g_one_stage
    always_comb begin
      slot_o          = one_slot;
      slot_o.gpur     = GP_TABLE;
      slot_o.g_gpa    = '0;
      slot_o.g_level  = '0;
      slot_o.g_pte_pa = '0;
      slot_o.g_pte    = '0;
    end

    assign issue_o     = one_issue;
    assign pass_o      = one_pass;
    assign done_o      = one_done;
    assign restart_o   = vs_restart;
    assign result_o    = one_result;
    assign fill_vs_o   = vs_fill;
    assign fill_g_o    = 1'b0;
    assign fill_nest_o = 1'b0;
    assign fill_o      = vs_fill_data;
  end

  `PT_ASSERT_ONEHOT0(step_one_outcome, {issue_o, pass_o, done_o})

endmodule
