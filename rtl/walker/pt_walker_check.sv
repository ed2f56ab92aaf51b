// =============================================================================
// pt_walker_check.sv : PTE and address checks of one walk step
// =============================================================================

`include "pt_assert.svh"

module pt_walker_check
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_walker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // A step reads only part of the slot state
    // verilator lint_off UNUSEDSIGNAL
    input  pt_wslot_t            slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 rsp_i,
    input  logic      [XLEN-1:0] data_i,
    input  logic                 err_i,
    output pt_wchk_t             chk_o
);

  // verilator lint_off UNUSEDSIGNAL
  pt_walk_req_t             req;
  pt_wctx_t                 ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic                     first_stage;
  logic         [LVL_W-1:0] level;
  logic                     valid;
  logic                     rd;
  logic                     wr;
  logic                     ex;
  logic                     user;
  logic                     accessed;
  logic                     dirty;
  logic                     reserved;
  logic                     leaf;
  logic                     bad_pte;
  logic                     misaligned;
  logic                     perm_ok;
  logic                     perm_dep;
  logic                     need_dirty;
  logic                     adue;
  logic                     after_vs_leaf;
  logic                     range_bad;
  logic                     guest_width_bad;

  assign req = slot_i.req;
  assign ctx = slot_i.req.ctx;
  assign first_stage = slot_i.phase == PH_VS_PTE;
  assign level = first_stage ? slot_i.vs_level : slot_i.g_level;

  // ===========================================================================
  // PTE decode
  // ===========================================================================
  assign valid = data_i[PTE_V];
  assign rd = data_i[PTE_R];
  assign wr = data_i[PTE_W];
  assign ex = data_i[PTE_X];
  assign user = data_i[PTE_U];
  assign accessed = data_i[PTE_A];
  assign dirty = data_i[PTE_D];

  // Svpbmt and Svnapot are not implemented, so bits 63:54 are all reserved
  assign reserved = data_i[XLEN-1:54] != '0;
  assign leaf = rd || ex;
  assign misaligned = (data_i[PTE_PPN+:PPN_W] & pt_low_mask(level)) != '0;

  assign bad_pte = !valid || (wr && !rd) || reserved
      || (!leaf && (level == '0 || dirty || accessed || user));

  // ===========================================================================
  // Leaf permission
  // ===========================================================================
  always_comb begin
    perm_ok    = 1'b0;
    perm_dep   = 1'b1;
    need_dirty = 1'b0;
    if (first_stage) begin
      logic user_ok;
      user_ok    = req.priv_u ? user : (!user || (ctx.sum && req.access != ACC_FETCH));
      need_dirty = req.access == ACC_STORE;
      unique case (req.access)
        ACC_FETCH: perm_ok = ex && user_ok;
        ACC_STORE: perm_ok = wr && user_ok;
        default:   perm_ok = (req.hlvx ? ex : (rd || (ctx.mxr && ex))) && user_ok;
      endcase
    end else begin
      unique case (slot_i.gpur)
        GP_TABLE: begin
          perm_ok  = rd || (ctx.g_mxr && ex);
          perm_dep = 1'b0;
        end
        GP_VSAD: begin
          perm_ok    = wr;
          need_dirty = 1'b1;
        end
        default: begin
          need_dirty = req.access == ACC_STORE;
          unique case (req.access)
            ACC_FETCH: perm_ok = ex;
            ACC_STORE: perm_ok = wr;
            default:   perm_ok = req.hlvx ? ex : (rd || (ctx.g_mxr && ex));
          endcase
        end
      endcase
    end
  end

  assign adue = first_stage ? ctx.adue : ctx.g_adue;

  // A G-stage fault of the final address or of a VS-stage A/D update comes
  // after the VS leaf passed checks of this access type. Another access type
  // could have faulted at that leaf first, so the fault goes only to waiters
  // of the same access.
  assign after_vs_leaf = !first_stage && slot_i.gpur != GP_TABLE;

  // ===========================================================================
  // Address range
  // ===========================================================================
  always_comb begin
    // Only the bits above the table indices are checked
    // verilator lint_off UNUSEDSIGNAL
    logic [FULL_VPN_W-1:0] vpn;
    // verilator lint_on UNUSEDSIGNAL
    vpn       = req.vpn;
    range_bad = 1'b0;
    unique case (ctx.s_mode)
      MODE_SV39: range_bad = vpn[FULL_VPN_W-1:26] != {(FULL_VPN_W - 26) {vpn[26]}};
      MODE_SV48: range_bad = vpn[FULL_VPN_W-1:35] != {(FULL_VPN_W - 35) {vpn[35]}};
      MODE_SV57: range_bad = vpn[FULL_VPN_W-1:44] != {(FULL_VPN_W - 44) {vpn[44]}};
      // vsatp Bare: the VA is the guest physical address, checked against
      // the G-stage width before any PTE is read
      default: begin
        unique case (ctx.g_mode)
          MODE_SV39: range_bad = ctx.virt && (vpn >> 29) != '0;
          MODE_SV48: range_bad = ctx.virt && (vpn >> 38) != '0;
          MODE_SV57: range_bad = ctx.virt && (vpn >> (GADDR_W - 12)) != '0;
          default:   range_bad = ctx.virt && (vpn >> (PA_W - 12)) != '0;
        endcase
      end
    endcase
  end

  assign guest_width_bad = pt_guest_width_bad(slot_i.g_gpa, ctx.g_mode);

  // ===========================================================================
  // Result
  // ===========================================================================
  always_comb begin
    chk_o = '0;
    chk_o.kind = FLT_PAGE;
    chk_o.leaf = leaf;
    chk_o.implicit = slot_i.phase == PH_GLOOK || slot_i.phase == PH_G_PTE || slot_i.phase == PH_G_AD
        ? slot_i.gpur != GP_LEAF : 1'b0;
    chk_o.gpa = XLEN'(slot_i.g_gpa);
    chk_o.cmp_ok = slot_i.phase == PH_VS_AD ? data_i == slot_i.vs_pte : data_i == slot_i.g_pte;

    if (rsp_i && err_i) begin
      chk_o.fault    = 1'b1;
      chk_o.kind     = FLT_ACCESS;
      chk_o.dep      = after_vs_leaf || slot_i.phase == PH_VS_AD;
      chk_o.implicit = 1'b0;
      chk_o.gpa      = '0;
    end else begin
      unique case (slot_i.phase)
        PH_LOOK: begin
          chk_o.fault    = range_bad;
          chk_o.implicit = 1'b0;
          chk_o.gpa      = '0;
          if (ctx.virt && ctx.s_mode == MODE_BARE) begin
            chk_o.kind = ctx.g_mode == MODE_BARE ? FLT_ACCESS : FLT_GUEST;
            chk_o.gpa  = {req.vpn, 12'h000};
          end
        end
        PH_GLOOK: begin
          chk_o.fault = guest_width_bad;
          chk_o.kind  = FLT_GUEST;
          chk_o.dep   = after_vs_leaf;
        end
        PH_VS_PTE, PH_G_PTE: begin
          chk_o.kind = first_stage ? FLT_PAGE : FLT_GUEST;
          if (!first_stage && slot_i.gpur != GP_LEAF) begin
            chk_o.implicit = 1'b1;
          end
          if (first_stage) begin
            chk_o.gpa      = '0;
            chk_o.implicit = 1'b0;
          end
          if (bad_pte || (leaf && misaligned) || (leaf && !first_stage && !user)) begin
            chk_o.fault = 1'b1;
            chk_o.dep   = after_vs_leaf;
          end else if (leaf && !perm_ok) begin
            chk_o.fault = 1'b1;
            chk_o.dep   = perm_dep || after_vs_leaf;
          end else if (leaf && (!accessed || (need_dirty && !dirty))) begin
            if (adue) begin
              chk_o.need_ad = 1'b1;
            end else begin
              chk_o.fault = 1'b1;
              chk_o.dep   = first_stage || slot_i.gpur != GP_TABLE;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  `PT_ASSERT(check_fault_or_update, !(chk_o.fault && chk_o.need_ad))
  `PT_ASSERT(check_access_plain, chk_o.kind == FLT_ACCESS |-> !chk_o.implicit)

endmodule
