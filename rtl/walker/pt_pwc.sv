// =============================================================================
// pt_pwc.sv : walk caches with VMID partitions
// =============================================================================

`include "pt_assert.svh"

module pt_pwc
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_walker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup key, compared in S1
    input logic                      lookup_i,
    // Only the tag fields of the context and action are compared
    // verilator lint_off UNUSEDSIGNAL
    input pt_wctx_t                  key_ctx_i,
    input logic     [     VPN_W-1:0] key_vpn_i,
    input logic     [    GPPN_W-1:0] key_gppn_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [WALK_SLOTS-1:0] key_pick_i,

    // Context of every walk slot, and the slot that took a walk in the cycle
    // before, with that walk's context from a register
    // verilator lint_off UNUSEDSIGNAL
    input pt_wctx_t [WALK_SLOTS-1:0] slot_ctx_i,
    input pt_wctx_t                  new_ctx_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [WALK_SLOTS-1:0] new_pick_i,

    // First-stage cache, S2
    output logic              vs_hit_o,
    output logic [ LVL_W-1:0] vs_level_o,
    output logic              vs_glb_o,
    output logic [ PPN_W-1:0] vs_ppn_o,
    output logic [LEVELS-1:0] vs_level_hit_o,

    // G-stage cache, S2
    output logic              g_hit_o,
    output logic [ LVL_W-1:0] g_level_o,
    output logic [ PPN_W-1:0] g_ppn_o,
    output logic [LEVELS-1:0] g_level_hit_o,

    // Nested cache, S2
    output logic              nest_hit_o,
    output logic [ LVL_W-1:0] nest_level_o,
    output logic              nest_glb_o,
    output logic [ PPN_W-1:0] nest_gppn_o,
    output logic [ PPN_W-1:0] nest_hppn_o,
    output logic [LEVELS-1:0] nest_level_hit_o,

    // Fill from S2, written one cycle later
    input logic         fill_vs_i,
    input logic         fill_g_i,
    input logic         fill_nest_i,
    input pt_pwc_fill_t fill_i,

    // One applied shootdown action
    input logic       purge_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input pt_action_t purge_i,
    // verilator lint_on UNUSEDSIGNAL

    input pt_part_cfg_t part_i
);

  logic                fill_vs_q;
  logic         [31:0] vs_mask;
  logic         [31:0] vs_mask_q;

  // G-stage and nested fields, unread in the NATIVE build
  // verilator lint_off UNUSEDSIGNAL
  pt_pwc_fill_t        fill_q;
  logic                fill_g_q;
  logic                fill_nest_q;
  logic         [31:0] g_mask;
  logic         [31:0] g_mask_q;
  logic         [15:0] nest_mask;
  logic         [15:0] nest_mask_q;
  logic                g_kill;
  logic                g_all;
  logic                nest_kill;
  logic                nest_all;
  logic                nest_asid_care;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Fill register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_vs_q   <= 1'b0;
      fill_g_q    <= 1'b0;
      fill_nest_q <= 1'b0;
    end else begin
      fill_vs_q   <= fill_vs_i && !purge_valid_i;
      fill_g_q    <= fill_g_i && !purge_valid_i;
      fill_nest_q <= fill_nest_i && !purge_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_vs_i || fill_g_i || fill_nest_i) begin
      fill_q <= fill_i;
    end
  end

  // The masks feed the victim arbiters every cycle, so they are reset. They
  // load in every cycle rather than with the fill strobes, which arrive late
  // from S2, and only the masks of a fill's own cycle are ever used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vs_mask_q   <= '0;
      g_mask_q    <= '0;
      nest_mask_q <= '0;
    end else begin
      vs_mask_q   <= vs_mask;
      g_mask_q    <= g_mask;
      nest_mask_q <= nest_mask;
    end
  end

  // ===========================================================================
  // Partition of the filling VMID
  // ===========================================================================

  // The masks are looked up in S2 and registered with the fill, which keeps
  // the partition registers and the VMID compare off the victim select. A
  // fill that is in S2 when a partition changes keeps the old masks. A V=0
  // walk has no VMID and always takes the default masks.
  always_comb begin
    logic found;
    found     = 1'b0;
    vs_mask   = part_i.vs_default;
    g_mask    = part_i.g_default;
    nest_mask = part_i.nest_default;
    for (int unsigned p = 0; p < PARTITIONS; p++) begin
      if (!found && fill_i.virt && part_i.part[p].valid && part_i.part[p].vmid == fill_i.vmid) begin
        found     = 1'b1;
        vs_mask   = part_i.part[p].vs_mask;
        g_mask    = part_i.part[p].g_mask;
        nest_mask = part_i.part[p].nest_mask;
      end
    end
  end

  // ===========================================================================
  // Invalidation per cache
  // ===========================================================================
  logic vs_kill;
  logic vs_all;
  logic vs_virt_care;
  logic vs_virt;
  logic vs_vmid_care;
  logic vs_asid_care;

  always_comb begin
    vs_kill        = 1'b0;
    vs_all         = 1'b0;
    vs_virt_care   = 1'b1;
    vs_virt        = purge_i.scope_vs;
    vs_vmid_care   = purge_i.scope_vs;
    vs_asid_care   = 1'b0;
    g_kill         = 1'b0;
    g_all          = 1'b0;
    nest_kill      = 1'b0;
    nest_all       = 1'b0;
    nest_asid_care = 1'b0;
    unique case (purge_i.kind)
      SD_ASID: begin
        vs_kill        = 1'b1;
        vs_asid_care   = 1'b1;
        nest_kill      = purge_i.scope_vs;
        nest_asid_care = 1'b1;
      end
      SD_GPA: begin
        nest_kill = 1'b1;
        nest_all  = purge_i.every;
      end
      SD_VMID: begin
        vs_kill      = 1'b1;
        vs_virt      = 1'b1;
        vs_vmid_care = 1'b1;
        g_kill       = 1'b1;
        nest_kill    = 1'b1;
      end
      SD_ALL: begin
        vs_kill   = 1'b1;
        vs_all    = purge_i.every;
        g_kill    = purge_i.every;
        g_all     = purge_i.every;
        nest_kill = purge_i.every || purge_i.scope_vs;
        nest_all  = purge_i.every;
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // First-stage cache, also used by V=0 walks
  // ===========================================================================
  // A V=0 context has its G-stage fields clear, so its tag is the satp root
  logic [WALK_SLOTS-1:0][VS_ROOT_W-1:0] vs_slot_root;

  always_comb begin
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      vs_slot_root[s] = pt_vs_tag(slot_ctx_i[s]);
    end
  end

  pt_pwc_bank #(
      .ENTRIES (PWC_VS),
      .PREFIX_W(VS_PREFIX_W),
      .DATA_W  (PPN_W),
      .ROOT_W  (VS_ROOT_W),
      .USE_ASID(1'b1)
  ) u_vs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_i         (lookup_i),
      .key_virt_i       (key_ctx_i.virt),
      .key_mode_i       ({2'b00, key_ctx_i.s_mode}),
      .key_vmid_i       (key_ctx_i.vmid),
      .key_asid_i       (key_ctx_i.asid),
      .key_prefix_i     (key_vpn_i[PREFIX_LOW+:VS_PREFIX_W]),
      .key_pick_i       (key_pick_i),
      .slot_root_i      (vs_slot_root),
      .new_pick_i       (new_pick_i),
      .new_root_i       (pt_vs_tag(new_ctx_i)),
      .hit_o            (vs_hit_o),
      .hit_level_o      (vs_level_o),
      .hit_glb_o        (vs_glb_o),
      .hit_data_o       (vs_ppn_o),
      .level_hit_o      (vs_level_hit_o),
      .fill_valid_i     (fill_vs_q && !purge_valid_i),
      .fill_mask_i      (PWC_VS'(vs_mask_q)),
      .fill_virt_i      (fill_q.virt),
      .fill_mode_i      ({2'b00, fill_q.s_mode}),
      .fill_vmid_i      (fill_q.vmid),
      .fill_asid_i      (fill_q.asid),
      .fill_root_i      (VS_ROOT_W'({fill_q.g_mode, fill_q.g_root, fill_q.s_root})),
      .fill_glb_i       (fill_q.glb),
      .fill_level_i     (fill_q.level),
      .fill_prefix_i    (fill_q.vpn[PREFIX_LOW+:VS_PREFIX_W]),
      .fill_data_i      (fill_q.ppn),
      .purge_valid_i    (purge_valid_i && vs_kill),
      .purge_all_i      (vs_all),
      .purge_virt_care_i(vs_virt_care),
      .purge_virt_i     (vs_virt),
      .purge_vmid_care_i(vs_vmid_care),
      .purge_vmid_i     (purge_i.vmid),
      .purge_asid_care_i(vs_asid_care),
      .purge_asid_i     (purge_i.asid)
  );

  // ===========================================================================
  // G-stage and nested caches, HYP build only
  // ===========================================================================
  if (HYP) begin : g_hyp
    logic [   2*PPN_W-1:0]                  nest_data;
    logic [WALK_SLOTS-1:0][   G_ROOT_W-1:0] g_slot_root;
    logic [WALK_SLOTS-1:0][NEST_ROOT_W-1:0] nest_slot_root;

    always_comb begin
      for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
        g_slot_root[s]    = pt_g_tag(slot_ctx_i[s]);
        nest_slot_root[s] = pt_nest_tag(slot_ctx_i[s]);
      end
    end

    pt_pwc_bank #(
        .ENTRIES (PWC_G),
        .PREFIX_W(G_PREFIX_W),
        .DATA_W  (PPN_W),
        .ROOT_W  (G_ROOT_W),
        .USE_ASID(1'b0)
    ) u_g (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .lookup_i         (lookup_i),
        .key_virt_i       (1'b1),
        .key_mode_i       ({2'b00, key_ctx_i.g_mode}),
        .key_vmid_i       (key_ctx_i.vmid),
        .key_asid_i       ('0),
        .key_prefix_i     (key_gppn_i[PREFIX_LOW+:G_PREFIX_W]),
        .key_pick_i       (key_pick_i),
        .slot_root_i      (g_slot_root),
        .new_pick_i       (new_pick_i),
        .new_root_i       (pt_g_tag(new_ctx_i)),
        .hit_o            (g_hit_o),
        .hit_level_o      (g_level_o),
        // G-stage entries carry no global bit
        // verilator lint_off PINCONNECTEMPTY
        .hit_glb_o        (),
        // verilator lint_on PINCONNECTEMPTY
        .hit_data_o       (g_ppn_o),
        .level_hit_o      (g_level_hit_o),
        .fill_valid_i     (fill_g_q && !purge_valid_i),
        .fill_mask_i      (PWC_G'(g_mask_q)),
        .fill_virt_i      (1'b1),
        .fill_mode_i      ({2'b00, fill_q.g_mode}),
        .fill_vmid_i      (fill_q.vmid),
        .fill_asid_i      ('0),
        .fill_root_i      (fill_q.g_root),
        .fill_glb_i       (1'b0),
        .fill_level_i     (fill_q.level),
        .fill_prefix_i    (fill_q.gppn[PREFIX_LOW+:G_PREFIX_W]),
        .fill_data_i      (fill_q.hppn),
        .purge_valid_i    (purge_valid_i && g_kill),
        .purge_all_i      (g_all),
        .purge_virt_care_i(1'b0),
        .purge_virt_i     (1'b1),
        .purge_vmid_care_i(1'b1),
        .purge_vmid_i     (purge_i.vmid),
        .purge_asid_care_i(1'b0),
        .purge_asid_i     ('0)
    );

    pt_pwc_bank #(
        .ENTRIES (PWC_NEST),
        .PREFIX_W(VS_PREFIX_W),
        .DATA_W  (2 * PPN_W),
        .ROOT_W  (NEST_ROOT_W),
        .USE_ASID(1'b1)
    ) u_nest (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .lookup_i         (lookup_i),
        .key_virt_i       (1'b1),
        .key_mode_i       ({key_ctx_i.g_mode, key_ctx_i.s_mode}),
        .key_vmid_i       (key_ctx_i.vmid),
        .key_asid_i       (key_ctx_i.asid),
        .key_prefix_i     (key_vpn_i[PREFIX_LOW+:VS_PREFIX_W]),
        .key_pick_i       (key_pick_i),
        .slot_root_i      (nest_slot_root),
        .new_pick_i       (new_pick_i),
        .new_root_i       (pt_nest_tag(new_ctx_i)),
        .hit_o            (nest_hit_o),
        .hit_level_o      (nest_level_o),
        .hit_glb_o        (nest_glb_o),
        .hit_data_o       (nest_data),
        .level_hit_o      (nest_level_hit_o),
        .fill_valid_i     (fill_nest_q && !purge_valid_i),
        .fill_mask_i      (PWC_NEST'(nest_mask_q)),
        .fill_virt_i      (1'b1),
        .fill_mode_i      ({fill_q.g_mode, fill_q.s_mode}),
        .fill_vmid_i      (fill_q.vmid),
        .fill_asid_i      (fill_q.asid),
        .fill_root_i      ({fill_q.g_root, fill_q.s_root}),
        .fill_glb_i       (fill_q.glb),
        .fill_level_i     (fill_q.level),
        .fill_prefix_i    (fill_q.vpn[PREFIX_LOW+:VS_PREFIX_W]),
        .fill_data_i      ({fill_q.ppn, fill_q.hppn}),
        .purge_valid_i    (purge_valid_i && nest_kill),
        .purge_all_i      (nest_all),
        .purge_virt_care_i(1'b0),
        .purge_virt_i     (1'b1),
        .purge_vmid_care_i(1'b1),
        .purge_vmid_i     (purge_i.vmid),
        .purge_asid_care_i(nest_asid_care),
        .purge_asid_i     (purge_i.asid)
    );

    assign nest_gppn_o = nest_data[2*PPN_W-1:PPN_W];
    assign nest_hppn_o = nest_data[PPN_W-1:0];
  end else begin : g_native
    assign g_hit_o          = 1'b0;
    assign g_level_o        = '0;
    assign g_ppn_o          = '0;
    assign g_level_hit_o    = '0;
    assign nest_hit_o       = 1'b0;
    assign nest_level_o     = '0;
    assign nest_glb_o       = 1'b0;
    assign nest_gppn_o      = '0;
    assign nest_hppn_o      = '0;
    assign nest_level_hit_o = '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT_ONEHOT0(pwc_one_fill, {fill_vs_i, fill_g_i, fill_nest_i})
  `PT_ASSERT(pwc_fill_not_on_purge, (fill_vs_i || fill_g_i || fill_nest_i) |-> !purge_valid_i)
  `PT_ASSERT(pwc_native_single_stage, HYP || !(fill_g_i || fill_nest_i))

endmodule
