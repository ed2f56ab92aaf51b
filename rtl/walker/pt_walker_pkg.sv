// =============================================================================
// pt_walker_pkg.sv : walker slot state, check results and helpers
// =============================================================================

package pt_walker_pkg;

  import pt_cfg_pkg::*;
  import pt_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LVL_W = 3;
  localparam int unsigned LEVELS = 1 << LVL_W;
  localparam int unsigned TOP_LEVEL = 4;
  localparam int unsigned IDX_W = 9;
  localparam int unsigned ROOT_X_W = 11;

  // A slot holds a guest physical address in GPA_W bits, and never fewer
  // than a host address has, because a VS-stage PTE can name any guest page
  // below 2^56. The NATIVE build keeps none, and its field is only sized so
  // that every slice of it is in range.
  localparam int unsigned GADDR_W = HYP && GPA_W > PA_W ? GPA_W : PA_W;
  localparam int unsigned GPPN_W = HYP ? GPA_W - 12 : 1;

  // Walk-cache prefixes start at address bit 21, the lowest that a level 1
  // entry compares. VS-stage modes reach VA bit 56 at most.
  localparam int unsigned PREFIX_LOW = 9;
  localparam int unsigned SV57_VPN_W = 45;
  localparam int unsigned VS_PREFIX_W = (VPN_W < SV57_VPN_W ? VPN_W : SV57_VPN_W) - PREFIX_LOW;
  localparam int unsigned G_PREFIX_W = HYP ? GPPN_W - PREFIX_LOW : 1;

  // Walk-cache root tags. A G-stage root leaves out the two bits below the
  // 16 KiB alignment of an x4 root, which name no other table. The VS tag of
  // a V=1 walk also holds the G-stage mode and root, because they map the
  // guest pages of its tables. The NATIVE build tags the first root only,
  // and its G field is only sized to be in range.
  localparam int unsigned G_ROOT_W = HYP ? PPN_W - 2 : 1;
  localparam int unsigned VS_ROOT_W = HYP ? PPN_W + $bits(pt_mode_e) + G_ROOT_W : PPN_W;
  localparam int unsigned NEST_ROOT_W = PPN_W + G_ROOT_W;

  // PTE fields
  localparam int unsigned PTE_V = 0;
  localparam int unsigned PTE_R = 1;
  localparam int unsigned PTE_W = 2;
  localparam int unsigned PTE_X = 3;
  localparam int unsigned PTE_U = 4;
  localparam int unsigned PTE_G = 5;
  localparam int unsigned PTE_A = 6;
  localparam int unsigned PTE_D = 7;
  localparam int unsigned PTE_PPN = 10;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  // What the next pass or memory answer of a slot means
  typedef enum logic [2:0] {
    PH_LOOK   = 3'd0,
    PH_GLOOK  = 3'd1,
    PH_VS_PTE = 3'd2,
    PH_G_PTE  = 3'd3,
    PH_VS_AD  = 3'd4,
    PH_G_AD   = 3'd5,
    PH_DONE   = 3'd6
  } pt_wphase_e;

  // Why a guest physical address is being translated
  typedef enum logic [1:0] {
    GP_TABLE = 2'd0,
    GP_LEAF  = 2'd1,
    GP_VSAD  = 2'd2
  } pt_gpur_e;

  typedef struct packed {
    pt_walk_req_t       req;
    pt_wphase_e         phase;
    pt_gpur_e           gpur;
    logic [LVL_W-1:0]   vs_level;
    logic [PPN_W-1:0]   vs_ppn;
    logic [PA_W-1:0]    vs_pte_pa;
    logic               glb;
    logic [XLEN-1:0]    vs_pte;
    logic [GADDR_W-1:0] g_gpa;
    logic [LVL_W-1:0]   g_level;
    logic [PA_W-1:0]    g_pte_pa;
    logic [XLEN-1:0]    g_pte;
  } pt_wslot_t;

  // PTE check of one pass
  typedef struct packed {
    logic            fault;
    pt_fault_e       kind;
    logic            dep;
    logic            implicit;
    logic [XLEN-1:0] gpa;
    logic            leaf;
    logic            need_ad;
    logic            cmp_ok;
  } pt_wchk_t;

  // One walk-cache fill
  typedef struct packed {
    logic                virt;
    pt_mode_e            s_mode;
    pt_mode_e            g_mode;
    logic [VMID_W-1:0]   vmid;
    logic [ASID_W-1:0]   asid;
    logic [PPN_W-1:0]    s_root;
    logic [G_ROOT_W-1:0] g_root;
    logic                glb;
    logic [LVL_W-1:0]    level;
    logic [VPN_W-1:0]    vpn;
    logic [GPPN_W-1:0]   gppn;
    logic [PPN_W-1:0]    ppn;
    logic [PPN_W-1:0]    hppn;
  } pt_pwc_fill_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Root tags of a walk context. The first-stage root sits in the low bits,
  // so the NATIVE build keeps it alone.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [VS_ROOT_W-1:0] pt_vs_tag(input pt_wctx_t ctx);
    return VS_ROOT_W'({ctx.g_mode, ctx.g_root[PPN_W-1:2], ctx.s_root});
  endfunction

  function automatic logic [G_ROOT_W-1:0] pt_g_tag(input pt_wctx_t ctx);
    return G_ROOT_W'(ctx.g_root >> 2);
  endfunction

  function automatic logic [NEST_ROOT_W-1:0] pt_nest_tag(input pt_wctx_t ctx);
    return NEST_ROOT_W'({ctx.g_root[PPN_W-1:2], ctx.s_root});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Level of the root table
  function automatic logic [LVL_W-1:0] pt_top_level(input pt_mode_e mode);
    unique case (mode)
      MODE_SV48: return LVL_W'(3);
      MODE_SV57: return LVL_W'(4);
      default:   return LVL_W'(2);
    endcase
  endfunction

  // PPN bits below the page of a leaf at this level
  function automatic logic [PPN_W-1:0] pt_low_mask(input logic [LVL_W-1:0] level);
    logic [PPN_W-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < PPN_W; i++) begin
      mask[i] = i < 9 * int'(level);
    end
    return mask;
  endfunction

  function automatic pt_pgsize_e pt_level_size(input logic [LVL_W-1:0] level);
    unique case (level)
      3'd0:    return PG_4K;
      3'd1:    return PG_2M;
      3'd2:    return PG_1G;
      3'd3:    return PG_512G;
      default: return PG_256T;
    endcase
  endfunction

  // Table index of a first-stage walk. The indices use only the bits of the
  // table levels.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ROOT_X_W-1:0] pt_vs_index(input logic [FULL_VPN_W-1:0] vpn,
                                                      input logic [LVL_W-1:0] level);
    unique case (level)
      3'd0:    return ROOT_X_W'(vpn[8:0]);
      3'd1:    return ROOT_X_W'(vpn[17:9]);
      3'd2:    return ROOT_X_W'(vpn[26:18]);
      3'd3:    return ROOT_X_W'(vpn[35:27]);
      default: return ROOT_X_W'(vpn[44:36]);
    endcase
  endfunction

  // Table index of a G-stage walk, two bits wider at the x4 root. The shifts
  // keep the NATIVE build, whose address is narrower, in range.
  function automatic logic [ROOT_X_W-1:0] pt_g_index(
      input logic [GADDR_W-1:0] gpa, input logic [LVL_W-1:0] level, input logic root);
    logic [ROOT_X_W-1:0] index;
    unique case (level)
      3'd0:    index = ROOT_X_W'(gpa >> 12);
      3'd1:    index = ROOT_X_W'(gpa >> 21);
      3'd2:    index = ROOT_X_W'(gpa >> 30);
      3'd3:    index = ROOT_X_W'(gpa >> 39);
      default: index = ROOT_X_W'(gpa >> 48);
    endcase
    if (!root) begin
      index[ROOT_X_W-1:IDX_W] = '0;
    end
    return index;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // The x4 root is 16 KiB aligned, so the index is ORed in
  function automatic logic [PA_W-1:0] pt_pte_addr(input logic [PPN_W-1:0] ppn,
                                                  input logic [ROOT_X_W-1:0] index);
    return {ppn, 12'h000} | PA_W'({index, 3'b000});
  endfunction

  // Guest page of a first-stage leaf at this level
  function automatic logic [PPN_W-1:0] pt_leaf_gppn(
      input logic [PPN_W-1:0] pte_ppn, input logic [PPN_W-1:0] vpn, input logic [LVL_W-1:0] level);
    logic [PPN_W-1:0] keep;
    keep = pt_low_mask(level);
    return (pte_ppn & ~keep) | (vpn & keep);
  endfunction

  // Guest physical address above the reach of the x4 root. A slot's address
  // never exceeds Sv57x4.
  function automatic logic pt_guest_width_bad(input logic [GADDR_W-1:0] gpa,
                                              input pt_mode_e g_mode);
    unique case (g_mode)
      MODE_SV39: return (gpa >> 41) != '0;
      MODE_SV48: return (gpa >> 50) != '0;
      default:   return 1'b0;
    endcase
  endfunction

  // Bits set by an A/D update
  function automatic logic [XLEN-1:0] pt_ad_bits(input logic dirty);
    logic [XLEN-1:0] bits;
    bits        = '0;
    bits[PTE_A] = 1'b1;
    bits[PTE_D] = dirty;
    return bits;
  endfunction

endpackage
