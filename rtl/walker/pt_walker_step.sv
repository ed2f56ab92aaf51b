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

    input pt_wslot_t            slot_i,
    input logic      [XLEN-1:0] data_i,
    input pt_wchk_t             chk_i,

    // Walk-cache hits of the step's lookup
    input logic              vs_hit_i,
    input logic [ LVL_W-1:0] vs_level_i,
    input logic              vs_glb_i,
    input logic [ PPN_W-1:0] vs_ppn_i,
    input logic [LEVELS-1:0] vs_level_hit_i,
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
  logic         [LVL_W-1:0] g_top;
  logic                     store;
  logic                     virt;

  assign req     = slot_i.req;
  assign ctx     = slot_i.req.ctx;
  assign pte_ppn = data_i[PTE_PPN+:PPN_W];
  assign vs_top  = pt_top_level(ctx.s_mode);
  assign g_top   = pt_top_level(ctx.g_mode);
  assign store   = req.access == ACC_STORE;
  assign virt    = HYP && ctx.virt;

  // ===========================================================================
  // Leaf result
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  function automatic pt_fill_t leaf_result(input pt_wslot_t slot);
    pt_fill_t             res;
    pt_wctx_t             wctx;
    logic                 vs_bare;
    logic                 g_bare;
    logic     [LVL_W-1:0] vs_lvl;
    logic     [LVL_W-1:0] g_lvl;
    logic     [LVL_W-1:0] size_lvl;
    logic     [PPN_W-1:0] gppn;
    logic     [PPN_W-1:0] hppn;
    logic     [PPN_W-1:0] keep;

    wctx    = slot.req.ctx;
    vs_bare = wctx.s_mode == MODE_BARE;
    g_bare  = !wctx.virt || wctx.g_mode == MODE_BARE;
    vs_lvl  = slot.vs_level;
    g_lvl   = slot.g_level;

    // Guest page of the walk, then its host page
    if (vs_bare) begin
      gppn = slot.req.vpn[PPN_W-1:0];
    end else begin
      keep = pt_low_mask(vs_lvl);
      gppn = (slot.vs_pte[PTE_PPN+:PPN_W] & ~keep) | (slot.req.vpn[PPN_W-1:0] & keep);
    end
    if (g_bare) begin
      hppn = gppn;
    end else begin
      keep = pt_low_mask(g_lvl);
      hppn = (slot.g_pte[PTE_PPN+:PPN_W] & ~keep) | (gppn & keep);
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
    res.entry.asid    = wctx.asid;
    res.entry.vmid    = wctx.vmid;
    res.entry.glb     = wctx.virt && vs_bare ? 1'b1 : slot.glb;
    res.entry.virt    = wctx.virt;
    res.entry.vs_bare = HYP && wctx.virt && vs_bare;
    res.entry.ppn     = hppn & ~keep;
    res.entry.frag    = !vs_bare && vs_lvl > size_lvl;
    // Every GPA action removes an entry whose G-stage page is larger than the
    // entry. A G-stage page above 2 MiB is marked as well, because the guest
    // hash names only one 2 MiB frame of it.
    res.entry.gbig    = wctx.virt && (g_bare || g_lvl > LVL_W'(1) || g_lvl > size_lvl);
    res.entry.ghash   = wctx.virt ? pt_ghash(FULL_VPN_W'(gppn)) : '0;
    res.entry.perm    = '1;
    res.entry.gperm   = '1;
    // A guest's Bare VS stage has no permissions to check, so they stay all set
    if (vs_bare && !wctx.virt) begin
      res.entry.perm.u = slot.req.priv_u;
    end else if (!vs_bare) begin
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
    if (!wctx.virt) begin
      res.entry.ghash = '0;
      res.entry.gbig  = 1'b0;
    end
    return res;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Next action
  // ===========================================================================
  always_comb begin
    pt_wslot_t             nxt;
    logic      [PPN_W-1:0] host;
    logic      [LVL_W-1:0] level;
    logic                  vs_done;
    logic                  g_start;
    logic                  g_done;

    nxt                     = slot_i;
    issue_o                 = 1'b0;
    pass_o                  = 1'b0;
    done_o                  = 1'b0;
    restart_o               = 1'b0;
    fill_vs_o               = 1'b0;
    fill_g_o                = 1'b0;
    fill_nest_o             = 1'b0;
    vs_done                 = 1'b0;
    g_start                 = 1'b0;
    g_done                  = 1'b0;
    host                    = '0;
    level                   = '0;

    fill_o                  = '0;
    fill_o.virt             = virt;
    fill_o.s_mode           = ctx.s_mode;
    fill_o.g_mode           = ctx.g_mode;
    fill_o.vmid             = ctx.vmid;
    fill_o.asid             = ctx.asid;
    fill_o.vpn              = req.vpn[VPN_W-1:0];
    fill_o.gppn             = GPPN_W'(slot_i.g_gpa[PA_W-1:12]);

    result_o                = '0;
    result_o.id             = req.id;
    result_o.result         = RES_FAULT;
    result_o.fault.kind     = chk_i.kind;
    result_o.fault.dep      = chk_i.dep;
    result_o.fault.implicit = chk_i.implicit;
    result_o.fault.gpa      = chk_i.gpa;
    result_o.fault.access   = req.access;
    result_o.fault.priv_u   = req.priv_u;
    result_o.fault.hlvx     = req.hlvx;

    if (chk_i.fault) begin
      done_o = 1'b1;
    end else begin
      unique case (slot_i.phase)

        // ---------------------------------------------------------------------
        // Walk start: deepest walk-cache hit
        // ---------------------------------------------------------------------
        PH_LOOK: begin
          nxt.glb = 1'b0;
          if (!virt && ctx.s_mode == MODE_BARE) begin
            done_o   = 1'b1;
            result_o = leaf_result(nxt);
          end else if (virt && ctx.s_mode == MODE_BARE) begin
            nxt.g_gpa = {req.vpn[PA_W-13:0], 12'h000};
            nxt.gpur  = GP_LEAF;
            nxt.phase = PH_GLOOK;
            pass_o    = 1'b1;
          end else if (virt && nest_hit_i && (!vs_hit_i || nest_level_i <= vs_level_i)) begin
            level         = nest_level_i - 1'b1;
            nxt.vs_level  = level;
            nxt.vs_ppn    = nest_gppn_i;
            nxt.glb       = nest_glb_i;
            nxt.vs_pte_pa = pt_pte_addr(nest_hppn_i, pt_vs_index(req.vpn, level));
            nxt.phase     = PH_VS_PTE;
            issue_o       = 1'b1;
          end else begin
            if (vs_hit_i) begin
              level      = vs_level_i - 1'b1;
              nxt.vs_ppn = vs_ppn_i;
              nxt.glb    = vs_glb_i;
            end else begin
              level      = vs_top;
              nxt.vs_ppn = ctx.s_root;
            end
            nxt.vs_level = level;
            if (virt) begin
              nxt.g_gpa = pt_pte_addr(nxt.vs_ppn, pt_vs_index(req.vpn, level));
              nxt.gpur  = GP_TABLE;
              nxt.phase = PH_GLOOK;
              pass_o    = 1'b1;
            end else begin
              nxt.vs_pte_pa = pt_pte_addr(nxt.vs_ppn, pt_vs_index(req.vpn, level));
              nxt.phase     = PH_VS_PTE;
              issue_o       = 1'b1;
            end
          end
        end

        // ---------------------------------------------------------------------
        // G-stage start
        // ---------------------------------------------------------------------
        PH_GLOOK: begin
          g_start = 1'b1;
        end

        // ---------------------------------------------------------------------
        // First-stage PTE
        // ---------------------------------------------------------------------
        PH_VS_PTE: begin
          nxt.glb = slot_i.glb || data_i[PTE_G];
          if (!chk_i.leaf) begin
            fill_vs_o    = !vs_level_hit_i[slot_i.vs_level];
            fill_o.glb   = nxt.glb;
            fill_o.level = slot_i.vs_level;
            fill_o.ppn   = pte_ppn;
            level        = slot_i.vs_level - 1'b1;
            nxt.vs_level = level;
            nxt.vs_ppn   = pte_ppn;
            if (virt) begin
              nxt.g_gpa = pt_pte_addr(pte_ppn, pt_vs_index(req.vpn, level));
              nxt.gpur  = GP_TABLE;
              // A Bare G stage would fill the nested cache in this step too
              if (ctx.g_mode == MODE_BARE) begin
                nxt.phase = PH_GLOOK;
                pass_o    = 1'b1;
              end else begin
                g_start = 1'b1;
              end
            end else begin
              nxt.vs_pte_pa = pt_pte_addr(pte_ppn, pt_vs_index(req.vpn, level));
              issue_o       = 1'b1;
            end
          end else begin
            nxt.vs_pte = data_i;
            if (chk_i.need_ad) begin
              if (virt) begin
                nxt.g_gpa = pt_pte_addr(slot_i.vs_ppn, pt_vs_index(req.vpn, slot_i.vs_level));
                nxt.gpur  = GP_VSAD;
                nxt.phase = PH_GLOOK;
                pass_o    = 1'b1;
              end else begin
                nxt.phase = PH_VS_AD;
                issue_o   = 1'b1;
              end
            end else begin
              vs_done = 1'b1;
            end
          end
        end

        // ---------------------------------------------------------------------
        // G-stage PTE
        // ---------------------------------------------------------------------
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

        // ---------------------------------------------------------------------
        // A/D updates, restarted when the PTE has changed
        // ---------------------------------------------------------------------
        PH_VS_AD: begin
          if (chk_i.cmp_ok) begin
            nxt.vs_pte = slot_i.vs_pte | pt_ad_bits(store);
            vs_done    = 1'b1;
          end else begin
            restart_o = 1'b1;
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

      // -----------------------------------------------------------------------
      // First-stage leaf checked and updated
      // -----------------------------------------------------------------------
      if (vs_done) begin
        if (virt) begin
          nxt.g_gpa = {pt_leaf_gppn(nxt.vs_pte[PTE_PPN+:PPN_W], req.vpn[PPN_W-1:0], slot_i.vs_level),
                       12'h000};
          nxt.gpur = GP_LEAF;
          if (slot_i.phase == PH_VS_PTE) begin
            g_start = 1'b1;
          end else begin
            nxt.phase = PH_GLOOK;
            pass_o    = 1'b1;
          end
        end else begin
          done_o   = 1'b1;
          result_o = leaf_result(nxt);
        end
      end

      // -----------------------------------------------------------------------
      // G-stage start
      // -----------------------------------------------------------------------
      // A first-stage PTE starts its G-stage walk in the same step. S1 looked
      // up the G-stage cache with the guest address taken from the PTE, so
      // the walk skips a second pass. The width check of that address is made
      // here, as S1 checked the old one.
      if (g_start) begin
        if (slot_i.phase == PH_VS_PTE && pt_guest_width_bad(nxt.g_gpa, ctx.g_mode)) begin
          done_o                  = 1'b1;
          result_o.fault.kind     = FLT_GUEST;
          result_o.fault.dep      = nxt.gpur != GP_TABLE;
          result_o.fault.implicit = nxt.gpur != GP_LEAF;
          result_o.fault.gpa      = XLEN'(nxt.g_gpa);
        end else if (ctx.g_mode == MODE_BARE) begin
          nxt.g_level = '0;
          host        = PPN_W'(nxt.g_gpa[PA_W-1:12]);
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

      // -----------------------------------------------------------------------
      // G-stage translation finished
      // -----------------------------------------------------------------------
      if (g_done) begin
        if (ctx.g_mode != MODE_BARE) begin
          logic [PPN_W-1:0] keep;
          keep = pt_low_mask(nxt.g_level);
          host = (nxt.g_pte[PTE_PPN+:PPN_W] & ~keep) | (PPN_W'(nxt.g_gpa[PA_W-1:12]) & keep);
        end
        unique case (nxt.gpur)
          GP_TABLE: begin
            nxt.vs_pte_pa = {host, nxt.g_gpa[11:0]};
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
            nxt.vs_pte_pa = {host, nxt.g_gpa[11:0]};
            nxt.phase     = PH_VS_AD;
            issue_o       = 1'b1;
          end
          default: begin
            done_o   = 1'b1;
            result_o = leaf_result(nxt);
          end
        endcase
      end
    end

    if (done_o) begin
      nxt.phase = PH_DONE;
    end

    // The NATIVE build keeps no G-stage state
    if (!HYP) begin
      nxt.gpur     = GP_TABLE;
      nxt.g_gpa    = '0;
      nxt.g_level  = '0;
      nxt.g_pte_pa = '0;
      nxt.g_pte    = '0;
    end
    slot_o = nxt;
  end

  `PT_ASSERT_ONEHOT0(step_one_outcome, {issue_o, pass_o, done_o})

endmodule
