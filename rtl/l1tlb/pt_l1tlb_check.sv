// =============================================================================
// pt_l1tlb_check.sv : L1 hit permission check and address
// =============================================================================

`include "pt_assert.svh"

module pt_l1tlb_check
  import pt_cfg_pkg::*;
  import pt_pkg::*;
(
    // Cached translation
    input logic                   virt_i,
    input logic                   vs_bare_i,
    input pt_pgsize_e             size_i,
    input logic       [PPN_W-1:0] ppn_i,
    input pt_perm_t               perm_i,
    input pt_gperm_t              gperm_i,

    // Request
    input logic       [XLEN-1:0] vaddr_i,
    input pt_access_e            access_i,
    input logic                  priv_u_i,
    input logic                  hlvx_i,
    input logic                  sum_i,
    input logic                  mxr_i,
    input logic                  g_mxr_i,

    // The request's context is no longer live and the entry may be of the
    // live tables under the same tag
    input logic gone_i,

    // Result
    output logic            page_fault_o,
    output logic            must_walk_o,
    output logic [PA_W-1:0] paddr_o
);

  `PT_STATIC_ASSERT(check_paddr_width, PA_W == PPN_W + 12)

  logic fetch;
  logic load;
  logic store;
  logic vs_allow;
  logic vs_priv_ok;
  logic g_allow;
  logic g_walk;

  assign fetch = access_i == ACC_FETCH;
  assign load  = access_i == ACC_LOAD;
  assign store = access_i == ACC_STORE;

  // ---------------------------------------------------------------------------
  // VS-stage or single-stage permissions
  // ---------------------------------------------------------------------------
  always_comb begin
    vs_allow = 1'b0;
    if (fetch) begin
      vs_allow = perm_i.x;
    end else if (load) begin
      vs_allow = hlvx_i ? perm_i.x : (perm_i.r || (perm_i.x && mxr_i));
    end else if (store) begin
      vs_allow = perm_i.w;
    end
  end

  always_comb begin
    if (perm_i.u) begin
      vs_priv_ok = priv_u_i || (!fetch && sum_i);
    end else begin
      vs_priv_ok = !priv_u_i;
    end
  end

  // ---------------------------------------------------------------------------
  // G-stage permissions; G-stage pages are always U
  // ---------------------------------------------------------------------------
  always_comb begin
    g_allow = 1'b0;
    if (fetch) begin
      g_allow = gperm_i.x;
    end else if (load) begin
      g_allow = hlvx_i ? gperm_i.x : (gperm_i.r || (gperm_i.x && g_mxr_i));
    end else if (store) begin
      g_allow = gperm_i.w;
    end
  end

  // A G-stage fault needs its guest physical address, which no entry holds, and
  // a clean G-stage page is either set dirty or faulted by the walker, so both
  // go back to the walker whatever the G-stage ADUE setting.
  assign g_walk = virt_i && (!g_allow || (store && !gperm_i.d));

  // A guest with vsatp Bare has no VS-stage checks at all. A store to a clean
  // page goes back to the walker, which sets D or faults on the PTE as it is
  // now, since another hart may have set D since this entry was filled.
  assign page_fault_o = !vs_bare_i && (!vs_allow || !vs_priv_ok);

  // A request of an earlier context may take the translation of an entry that
  // the live tables filled, but not its fault, so it walks its own tables.
  assign must_walk_o = page_fault_o ? gone_i : (!vs_bare_i && store && !perm_i.d) || g_walk;

  // ---------------------------------------------------------------------------
  // Physical address: the page offset grows with the page size
  // ---------------------------------------------------------------------------
  always_comb begin
    paddr_o = {ppn_i, vaddr_i[11:0]};
    for (int unsigned bit_index = 0; bit_index < PPN_W; bit_index++) begin
      if (int'(size_i) > int'(bit_index / 9)) begin
        paddr_o[12+bit_index] = vaddr_i[12+bit_index];
      end
    end
  end

endmodule
