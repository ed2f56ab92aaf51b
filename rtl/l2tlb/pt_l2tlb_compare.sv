// =============================================================================
// pt_l2tlb_compare.sv : S3 tag, context, range and parity compare
// =============================================================================

`include "pt_assert.svh"

module pt_l2tlb_compare
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_l2tlb_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which lint reads as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // The ops, the fill's entry and the RAM entries are used in part
    // verilator lint_off UNUSEDSIGNAL
    input pt_l2_op_t                       s2_op_i,
    input logic                            s2_reads_i,
    input pt_tlb_entry_t                   s2_fill_entry_i,
    input pt_l2_op_t                       op_i,
    // verilator lint_on UNUSEDSIGNAL
    input pt_l2_entry_t  [   ALL_WAYS-1:0] entry_i,
    input logic          [   ALL_WAYS-1:0] valid_i,
    input pt_l2_probe_t  [  PROBE_CTX-1:0] probe_i,
    input pt_l2_sweep_t  [SWEEP_SLOTS-1:0] sweep_i,

    output logic [ALL_WAYS-1:0] hit_o,
    output logic [ALL_WAYS-1:0] same_o,
    output logic [ALL_WAYS-1:0] cover_o,
    output logic [ALL_WAYS-1:0] parity_error_o
);

  localparam int unsigned MID_FRAME_W = VPN_W - MID_LSB;
  localparam int unsigned BIG_FRAME_W = VPN_W - BIG_LSB;

  // verilator lint_off UNUSEDSIGNAL
  logic         [   VPN_W-1:0] vpn;
  // verilator lint_on UNUSEDSIGNAL
  logic                        lookup_q;
  logic                        fill_q;
  logic                        probe_q;
  logic                        sweep_q;
  logic                        reads_q;
  logic                        key_virt_q;
  logic                        key_vs_bare_q;
  logic         [  VMID_W-1:0] key_vmid_q;
  logic         [  ASID_W-1:0] key_asid_q;
  logic                        key_glb_q;
  logic         [ALL_WAYS-1:0] in_set;
  logic         [ALL_WAYS-1:0] good;
  logic         [ALL_WAYS-1:0] page;
  logic         [ALL_WAYS-1:0] context_ok;
  logic         [ALL_WAYS-1:0] target_way;

  // The ADDR action that the op belongs to
  pt_l2_probe_t                probe;
  assign probe = probe_i[op_i.probe_ctx];

  assign vpn   = op_i.miss.vpn[VPN_W-1:0];

  // ---------------------------------------------------------------------------
  // S2 decode
  // ---------------------------------------------------------------------------
  // The op flags and the compare key are formed from the S2 op and registered,
  // so that the S3 op kind does not head the compare and the answer select.
  // An address out of range for its modes never hits, which leaves it to the
  // walker to report the fault. Address bits above the tag are not compared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= 1'b0;
      fill_q   <= 1'b0;
      probe_q  <= 1'b0;
      sweep_q  <= 1'b0;
      reads_q  <= 1'b0;
    end else begin
      lookup_q <= s2_op_i.kind == OP_LOOKUP && pt_vpn_in_range(s2_op_i.miss.vpn, s2_op_i.miss.ctx);
      fill_q   <= s2_op_i.kind == OP_FILL;
      probe_q  <= s2_op_i.kind == OP_PROBE;
      sweep_q  <= s2_op_i.kind == OP_SWEEP;
      reads_q  <= s2_reads_i;
    end
  end

  // A fill compares its own entry's context, so it finds what a lookup would
  always_ff @(posedge clk_i) begin
    if (s2_op_i.kind == OP_FILL) begin
      key_virt_q    <= s2_fill_entry_i.virt;
      key_vs_bare_q <= s2_fill_entry_i.vs_bare;
      key_vmid_q    <= s2_fill_entry_i.vmid;
      key_asid_q    <= s2_fill_entry_i.asid;
      key_glb_q     <= s2_fill_entry_i.glb;
    end else begin
      key_virt_q    <= s2_op_i.miss.ctx.virt;
      key_vs_bare_q <= s2_op_i.miss.ctx.virt && s2_op_i.miss.ctx.s_mode == MODE_BARE;
      key_vmid_q    <= s2_op_i.miss.ctx.vmid;
      key_asid_q    <= s2_op_i.miss.ctx.asid;
      key_glb_q     <= 1'b0;
    end
  end

  always_comb begin
    in_set = {ALL_WAYS{reads_q}};
    if (!op_i.sp_enable) begin
      in_set[ALL_WAYS-1:SP_BASE] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Parity and valid
  // ---------------------------------------------------------------------------
  for (genvar way = 0; way < ALL_WAYS; way++) begin : g_parity
    logic sum_bad;
    assign sum_bad             = entry_parity(entry_i[way]) != entry_i[way].parity;
    assign parity_error_o[way] = in_set[way] && valid_i[way] && sum_bad;
    assign good[way]           = in_set[way] && valid_i[way] && !sum_bad;
  end

  // ---------------------------------------------------------------------------
  // Page and context
  // ---------------------------------------------------------------------------
  for (genvar way = 0; way < ALL_WAYS; way++) begin : g_page
    if (way < SP_BASE) begin : g_small
      assign page[way]       = entry_i[way].tag == vpn[VPN_W-1:SET_W];
      assign target_way[way] = op_i.target == ARR_4K;
    end else if (way < BIG_INDEX) begin : g_mid
      assign page[way] = entry_i[way].tag[ETAG_W-1:MID_TAG_LSB] == vpn[VPN_W-1:MID_LSB+SP_SET_W];
      assign target_way[way] = op_i.target == ARR_MID;
    end else begin : g_big
      assign page[way] = entry_i[way].tag[ETAG_W-1:BIG_TAG_LSB] == vpn[VPN_W-1:BIG_LSB+SP_SET_W];
      assign target_way[way] = op_i.target == ARR_BIG;
    end

    assign context_ok[way] = entry_i[way].virt == key_virt_q
                             && entry_i[way].vs_bare == key_vs_bare_q
                             && (!key_virt_q || entry_i[way].vmid == key_vmid_q)
                             && (entry_i[way].glb || key_glb_q || entry_i[way].asid == key_asid_q);

    assign hit_o[way] = lookup_q && good[way] && page[way] && context_ok[way];
    assign same_o[way] = fill_q && target_way[way] && good[way] && page[way] && context_ok[way];
  end

  // ---------------------------------------------------------------------------
  // Purge coverage
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic probe_context(input pt_l2_entry_t entry);
    logic scope;
    scope = probe.scope_vs ? entry.virt && entry.vmid == probe.vmid : !entry.virt;
    return scope && (!probe.use_asid || (!entry.glb && entry.asid == probe.asid));
  endfunction

  function automatic logic sweep_covers(input pt_l2_entry_t entry);
    logic covered;
    covered = 1'b0;
    for (int unsigned slot = 0; slot < SWEEP_SLOTS; slot++) begin
      logic vs_match;
      vs_match = entry.virt && entry.vmid == sweep_i[slot].vmid;
      if (sweep_i[slot].valid) begin
        unique case (sweep_i[slot].kind)
          SD_ASID:
          covered |= !entry.glb && entry.asid == sweep_i[slot].asid
                              && (sweep_i[slot].scope_vs ? vs_match : !entry.virt);
          default: covered |= vs_match;
        endcase
      end
    end
    return covered;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  for (genvar way = 0; way < ALL_WAYS; way++) begin : g_cover
    logic range_hit;

    if (way < SP_BASE) begin : g_small
      logic [ETAG_W-1:0] first_tag;
      logic [ETAG_W-1:0] second_tag;
      assign first_tag = op_i.probe_carry ? probe.tag_next : probe.tag_base;
      assign second_tag = op_i.probe_carry ? probe.tag_after : probe.tag_next;
      assign range_hit  = entry_i[way].tag == first_tag
                          || (op_i.probe_second && entry_i[way].tag == second_tag);
    end else if (way < BIG_INDEX) begin : g_mid
      logic [MID_FRAME_W-1:0] frame;
      assign frame     = {entry_i[way].tag[ETAG_W-1:MID_TAG_LSB], op_i.mid_set};
      assign range_hit = frame == probe.mid_first || frame == probe.mid_last;
    end else begin : g_big
      logic [BIG_FRAME_W-1:0] frame;
      assign frame     = {entry_i[way].tag[ETAG_W-1:BIG_TAG_LSB], op_i.big_set};
      assign range_hit = frame == probe.big_first || frame == probe.big_last;
    end

    always_comb begin
      cover_o[way] = 1'b0;
      if (probe_q) begin
        cover_o[way] = good[way] && range_hit && probe_context(entry_i[way]);
      end else if (sweep_q) begin
        cover_o[way] = good[way] && sweep_covers(entry_i[way]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `PT_ASSERT_ONEHOT0(compare_fill_one_copy, same_o)
  `PT_ASSERT(compare_lookup_flag, lookup_q |-> op_i.kind == OP_LOOKUP)
  `PT_ASSERT(compare_fill_flag, fill_q == (op_i.kind == OP_FILL))
  `PT_ASSERT(compare_purge_flags,
             probe_q == (op_i.kind == OP_PROBE) && sweep_q == (op_i.kind == OP_SWEEP))

endmodule
