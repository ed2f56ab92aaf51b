// =============================================================================
// pt_l1tlb_array.sv : L1 entries, tag compare and replacement
// =============================================================================

`include "pt_assert.svh"

module pt_l1tlb_array
  import pt_cfg_pkg::*;
  import pt_pkg::*;
#(
    parameter  int unsigned ENTRIES = 48,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup, stage 1
    input  logic               lookup_valid_i,
    input  logic [  VPN_W-1:0] lookup_vpn_i,
    input  logic               lookup_virt_i,
    input  logic               lookup_vs_bare_i,
    input  logic [ ASID_W-1:0] lookup_asid_i,
    input  logic [ VMID_W-1:0] lookup_vmid_i,
    output logic [ENTRIES-1:0] lookup_hit_o,

    // Read of the selected entry, stage 2
    input  logic          [ENTRIES-1:0] read_select_i,
    output pt_tlb_entry_t               read_entry_o,
    output logic                        read_parity_err_o,

    // Fill, written in the following cycle unless blocked then
    input logic          write_valid_i,
    input pt_tlb_entry_t write_entry_i,
    input logic          write_block_i,

    // Invalidation
    input logic [ENTRIES-1:0] clear_i,
    input logic               flush_i,

    // Replacement
    input logic               touch_valid_i,
    input logic [INDEX_W-1:0] touch_index_i,

    // State seen by stage 2 and the purge compare
    output logic          [ENTRIES-1:0] valid_o,
    output logic          [ENTRIES-1:0] kept_o,
    output logic          [ENTRIES-1:0] fill_hit_o,
    output pt_tlb_entry_t [ENTRIES-1:0] entries_o
);

  localparam int unsigned CHUNKS = VPN_CHUNKS;

  pt_tlb_entry_t [ENTRIES-1:0] entry_q;
  logic          [ENTRIES-1:0] parity_q;
  logic          [ENTRIES-1:0] valid_q;
  logic          [ENTRIES-1:0] valid_d;
  logic                        pending_q;
  pt_tlb_entry_t               pending_entry_q;
  logic                        write;
  logic          [ENTRIES-1:0] fill_hit_q;

  assign valid_o    = valid_q;
  assign kept_o     = flush_i ? '0 : ~clear_i;
  assign fill_hit_o = fill_hit_q;
  assign entries_o  = entry_q;

  // ---------------------------------------------------------------------------
  // Lookup compare
  // ---------------------------------------------------------------------------
  // Only the tag fields take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tag_match(input pt_tlb_entry_t entry, input logic [VPN_W-1:0] vpn,
                                     input logic virt, input logic vs_bare,
                                     input logic [ASID_W-1:0] asid, input logic [VMID_W-1:0] vmid);
    logic vpn_match;
    vpn_match = 1'b1;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      vpn_match &= pt_vpn_chunk(entry.vpn, chunk) == pt_vpn_chunk(vpn, chunk) ||
          int'(entry.size) > int'(chunk);
    end
    return vpn_match && entry.virt == virt && entry.vs_bare == vs_bare
        && (entry.glb || entry.asid == asid) && (!entry.virt || entry.vmid == vmid);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [ENTRIES-1:0] held_match;
  logic [ENTRIES-1:0] replaced;
  logic [ENTRIES-1:0] victim_select;
  logic [INDEX_W-1:0] plru_victim;
  logic [ENTRIES-1:0] plru_onehot;
  logic               pending_match;
  logic [ENTRIES-1:0] overlap;
  logic [ENTRIES-1:0] overlap_first;
  logic [ENTRIES-1:0] invalid_first;
  logic [ENTRIES-1:0] write_select;
  logic [ENTRIES-1:0] write_clear;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_lookup
    assign held_match[index] = valid_q[index] && tag_match(
        entry_q[index], lookup_vpn_i, lookup_virt_i, lookup_vs_bare_i, lookup_asid_i, lookup_vmid_i
    );
  end

  // The fill written at the end of this cycle is seen already, so that a
  // replay right behind the fill hits it. That hit is registered here, at the
  // entry the fill goes to, and stage 2 adds it to its hit vector, which
  // keeps the fill target select off the stage 1 hit register. An entry that
  // matches the lookup and the fill overlaps the fill, so it is replaced or
  // cleared and no held hit remains beside the fill's.
  assign pending_match = write && tag_match(
      pending_entry_q, lookup_vpn_i, lookup_virt_i, lookup_vs_bare_i, lookup_asid_i, lookup_vmid_i
  );

  // Entries the fill replaces or clears: every overlapping one, else the
  // victim when no entry is free
  assign victim_select = overlap == '0 && valid_q == '1 ? plru_onehot : '0;
  assign replaced      = write ? overlap | victim_select : '0;
  assign lookup_hit_o  = held_match & ~replaced;

  // ---------------------------------------------------------------------------
  // Stage 2 read and parity
  // ---------------------------------------------------------------------------
  // The fields that stage 2 does not read, the tag, are checked in every
  // entry from its flops, beside the hit select, and only the fields that the
  // permission check reads follow the select into the parity tree. Only a
  // single hit reads the result.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tag_parity(input pt_tlb_entry_t entry);
    return ^{entry.vpn, entry.asid, entry.vmid, entry.glb, entry.frag, entry.gbig, entry.ghash};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [ENTRIES-1:0] tag_bad;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_parity
    assign tag_bad[index] = tag_parity(entry_q[index]) ^ parity_q[index];
  end

  always_comb begin
    read_entry_o = '0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      read_entry_o |= read_select_i[index] ? entry_q[index] : '0;
    end
  end

  assign read_parity_err_o = ^{read_entry_o.size, read_entry_o.virt, read_entry_o.vs_bare,
                               read_entry_o.ppn, read_entry_o.perm, read_entry_o.gperm,
                               (read_select_i & tag_bad) != '0};

  // ---------------------------------------------------------------------------
  // Fill target: the entry already holding the page, else the victim
  // ---------------------------------------------------------------------------
  logic [INDEX_W-1:0] write_index;
  logic               write_parity;

  // A fill is registered and written in the next cycle, so that the overlap
  // compare has the cycle of its arrival to itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= write_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      pending_entry_q <= write_entry_i;
    end
  end

  assign write = pending_q && !write_block_i;

  // Entries that overlap the fill at the larger of the two sizes and would hit
  // for one lookup context. Any one of them takes the fill, and the others are
  // cleared, so no lookup can hit twice after a remap to another page size.
  // Only the tag fields take part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic overlaps(input pt_tlb_entry_t held, input pt_tlb_entry_t incoming);
    logic vpn_match;
    vpn_match = 1'b1;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      vpn_match &= pt_vpn_chunk(held.vpn, chunk) == pt_vpn_chunk(incoming.vpn, chunk) ||
          int'(held.size) > int'(chunk) || int'(incoming.size) > int'(chunk);
    end
    return vpn_match && held.virt == incoming.virt && held.vs_bare == incoming.vs_bare
        && (held.glb || incoming.glb || held.asid == incoming.asid)
        && (!incoming.virt || held.vmid == incoming.vmid);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The compare is made as the fill arrives and registered beside it, so the
  // write starts from a flop. The entry written in that cycle is compared with
  // the fill it takes, and an entry cleared since drops out by its valid bit,
  // so the vector equals a compare made at the write.
  logic [ENTRIES-1:0] compare_d;
  logic [ENTRIES-1:0] compare_q;
  logic [ENTRIES-1:0] written_q;
  logic               pair_q;
  logic [ENTRIES-1:0] overlap_held;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_overlap
    assign compare_d[index] = overlaps(entry_q[index], write_entry_i);
  end

  // The entry written in the arrival cycle is selected after the registers,
  // so the replacement victim stays off the compare's D inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q <= '0;
      written_q <= '0;
      pair_q    <= 1'b0;
    end else if (write_valid_i) begin
      compare_q <= compare_d;
      written_q <= write ? write_select : '0;
      pair_q    <= overlaps(pending_entry_q, write_entry_i);
    end
  end

  assign overlap_held = (written_q & {ENTRIES{pair_q}}) | (compare_q & ~written_q);

  assign overlap = overlap_held & valid_q;

  // Lowest set bit by prefix ORs
  logic [ENTRIES-1:0] overlap_below;
  logic [ENTRIES-1:0] invalid_below;

  pt_prefix_or #(
      .N(ENTRIES)
  ) u_overlap_below (
      .bits_i (overlap),
      .below_o(overlap_below)
  );

  pt_prefix_or #(
      .N(ENTRIES)
  ) u_invalid_below (
      .bits_i (~valid_q),
      .below_o(invalid_below)
  );

  assign overlap_first = overlap & ~overlap_below;
  assign invalid_first = ~valid_q & ~invalid_below;

  always_comb begin
    if (overlap != '0) begin
      write_select = overlap_first;
    end else if (valid_q != '1) begin
      write_select = invalid_first;
    end else begin
      write_select = plru_onehot;
    end
  end

  assign write_clear = write ? overlap & ~overlap_first : '0;

  // The index for the replacement touch is encoded from each source apart and
  // selected last, which keeps the overlap compare short on the way to the tree.
  logic [INDEX_W-1:0] overlap_index;
  logic [INDEX_W-1:0] invalid_index;

  always_comb begin
    overlap_index = '0;
    invalid_index = '0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      overlap_index |= overlap_first[index] ? INDEX_W'(index) : '0;
      invalid_index |= invalid_first[index] ? INDEX_W'(index) : '0;
    end
  end

  always_comb begin
    if (overlap != '0) begin
      write_index = overlap_index;
    end else if (valid_q != '1) begin
      write_index = invalid_index;
    end else begin
      write_index = plru_victim;
    end
  end

  assign write_parity = ^pending_entry_q;

  // ---------------------------------------------------------------------------
  // Entry storage; invalidation wins over a write to the same entry
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      if (write && write_select[index]) begin
        entry_q[index]  <= pending_entry_q;
        parity_q[index] <= write_parity;
      end
    end
  end

  always_comb begin
    valid_d = valid_q;
    if (write) begin
      valid_d |= write_select;
    end
    valid_d &= ~(clear_i | write_clear);
    if (flush_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      fill_hit_q <= '0;
    end else begin
      valid_q    <= valid_d;
      fill_hit_q <= lookup_valid_i && pending_match && !flush_i ? write_select & ~clear_i : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pseudo-LRU; a fill touches ahead of a hit
  // ---------------------------------------------------------------------------
  // The victim comes from registers and is that of the tree's current state,
  // so the write enables start from flops
  pt_plru_tree_reg #(
      .N(ENTRIES)
  ) u_plru (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .touch_valid_i  (write || touch_valid_i),
      .touch_index_i  (write ? write_index : touch_index_i),
      .victim_o       (plru_victim),
      .victim_onehot_o(plru_onehot)
  );

  function automatic logic [ENTRIES-1:0] overlap_now(input pt_tlb_entry_t [ENTRIES-1:0] held,
                                                     input logic [ENTRIES-1:0] valid,
                                                     input pt_tlb_entry_t incoming);
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      overlap_now[index] = valid[index] && overlaps(held[index], incoming);
    end
  endfunction

  `PT_ASSERT(array_overlap_exact, pending_q |-> (overlap_held & valid_q) == overlap_now(
                                  entry_q, valid_q, pending_entry_q))
  `PT_ASSERT_ONEHOT0(array_write_onehot, write_select)
  `PT_ASSERT(array_write_target, write |-> write_select != '0)
  `PT_ASSERT(array_write_index, write |-> write_select[write_index])
  `PT_ASSERT(array_hit_valid, (lookup_hit_o & ~valid_q) == '0)
  `PT_ASSERT(array_replaced_same, write |-> replaced == ((write_select | write_clear) & valid_q))
  `PT_ASSERT_ONEHOT0(array_fill_hit_onehot, fill_hit_q)
  `PT_ASSERT(array_fill_hit_valid, (fill_hit_q & ~valid_q) == '0)
  `PT_ASSERT(array_touch_valid, touch_valid_i |-> valid_q[touch_index_i])
  `PT_ASSERT_KNOWN(array_valid_known, valid_q)

endmodule
