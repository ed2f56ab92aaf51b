// =============================================================================
// pt_pwc_bank.sv : one fully associative non-leaf walk cache
// =============================================================================

`include "pt_assert.svh"

module pt_pwc_bank
  import pt_cfg_pkg::*;
  import pt_pkg::*;
  import pt_walker_pkg::*;
#(
    parameter int unsigned ENTRIES  = 32,
    parameter int unsigned PREFIX_W = VPN_W,
    parameter int unsigned DATA_W   = PPN_W,
    parameter int unsigned ROOT_W   = PPN_W,
    parameter bit          USE_ASID = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup key, compared in S1
    input logic                  lookup_i,
    input logic                  key_virt_i,
    input logic [           3:0] key_mode_i,
    input logic [    VMID_W-1:0] key_vmid_i,
    input logic [    ASID_W-1:0] key_asid_i,
    input logic [  PREFIX_W-1:0] key_prefix_i,
    input logic [WALK_SLOTS-1:0] key_pick_i,

    // Root tag of every walk slot, and the slot that took a walk in the
    // cycle before, with that walk's tag from a register
    input logic [WALK_SLOTS-1:0][ROOT_W-1:0] slot_root_i,
    input logic [WALK_SLOTS-1:0]             new_pick_i,
    input logic [    ROOT_W-1:0]             new_root_i,

    // Deepest hit, chosen in S1 and read in S2
    output logic              hit_o,
    output logic [ LVL_W-1:0] hit_level_o,
    output logic              hit_glb_o,
    output logic [DATA_W-1:0] hit_data_o,
    output logic [LEVELS-1:0] level_hit_o,

    // Fill
    input logic                fill_valid_i,
    input logic [ ENTRIES-1:0] fill_mask_i,
    input logic                fill_virt_i,
    input logic [         3:0] fill_mode_i,
    input logic [  VMID_W-1:0] fill_vmid_i,
    input logic [  ASID_W-1:0] fill_asid_i,
    input logic [  ROOT_W-1:0] fill_root_i,
    input logic                fill_glb_i,
    input logic [   LVL_W-1:0] fill_level_i,
    input logic [PREFIX_W-1:0] fill_prefix_i,
    input logic [  DATA_W-1:0] fill_data_i,

    // Invalidation
    input logic              purge_valid_i,
    input logic              purge_all_i,
    input logic              purge_virt_care_i,
    input logic              purge_virt_i,
    input logic              purge_vmid_care_i,
    input logic [VMID_W-1:0] purge_vmid_i,
    input logic              purge_asid_care_i,
    input logic [ASID_W-1:0] purge_asid_i
);

  typedef struct packed {
    logic                virt;
    logic [3:0]          mode;
    logic [VMID_W-1:0]   vmid;
    logic [ASID_W-1:0]   asid;
    logic [ROOT_W-1:0]   root;
    logic                glb;
    logic [LVL_W-1:0]    level;
    logic [PREFIX_W-1:0] prefix;
    logic [DATA_W-1:0]   data;
  } entry_t;

  logic   [   ENTRIES-1:0]                 valid_q;
  entry_t [   ENTRIES-1:0]                 entry_q;
  logic   [   ENTRIES-1:0]                 match;
  logic   [    LEVELS-1:0][   ENTRIES-1:0] level_match;
  logic   [    LEVELS-1:0][   ENTRIES-1:0] level_match_q;
  logic   [   ENTRIES-1:0]                 written_q;
  logic   [   ENTRIES-1:0]                 alive;
  logic   [    LEVELS-1:0]                 match_level;
  logic   [     LVL_W-1:0]                 deepest_level;
  logic   [     LVL_W-1:0]                 deepest_level_q;
  logic   [   ENTRIES-1:0]                 deepest;
  logic   [   ENTRIES-1:0]                 deepest_q;
  logic   [   ENTRIES-1:0]                 deepest_live;
  logic   [   ENTRIES-1:0]                 chosen;
  logic   [   ENTRIES-1:0]                 live_below;
  logic   [   ENTRIES-1:0]                 free_below;
  logic   [   ENTRIES-1:0]                 kill;
  logic   [   ENTRIES-1:0]                 victim;
  logic   [   ENTRIES-1:0]                 load;
  logic   [   ENTRIES-1:0][WALK_SLOTS-1:0] same_root_q;
  logic   [   ENTRIES-1:0]                 root_ok;
  logic   [   ENTRIES-1:0]                 entry_new_same;
  logic   [WALK_SLOTS-1:0]                 fill_slot_same;
  logic   [   ENTRIES-1:0]                 free_in_mask;
  logic   [    LEVELS-1:0]                 level_ge_q        [ENTRIES];
  logic   [ TOP_LEVEL:1]                   fill_level_pick;
  logic   [   ENTRIES-1:0]                 rr_above_q;
  logic   [   ENTRIES-1:0]                 mask_above;
  logic   [ TOP_LEVEL:1][   ENTRIES-1:0]   level_pool;
  logic   [ TOP_LEVEL:1][   ENTRIES-1:0]   level_below;
  logic   [   ENTRIES-1:0]                 evict_below;
  logic   [   ENTRIES-1:0]                 rr_grant;
  logic                                    rr_advance;
  logic                                    fill_write;
  logic   [    LEVELS-1:0]                 deeper            [ENTRIES];

  // Prefix bit 0 is address bit 21, the lowest that a level 1 entry compares
  function automatic logic [PREFIX_W-1:0] prefix_mask(input logic [LVL_W-1:0] level);
    logic [PREFIX_W-1:0] mask;
    for (int i = 0; i < PREFIX_W; i++) begin
      mask[i] = i >= 9 * (int'(level) - 1);
    end
    return mask;
  endfunction

  // ===========================================================================
  // S1 compare
  // ===========================================================================
  // A stored prefix is zero below its level, so the key is compared through
  // one XOR per entry and the level mask applied after, which keeps the load
  // on each key bit to one gate per entry. The root tag is not compared here
  // but read as one bit per entry through the S1 slot select.
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      root_ok[i] = (same_root_q[i] & key_pick_i) != '0;
      match[i] = valid_q[i]
          && root_ok[i]
          && entry_q[i].virt == key_virt_i
          && entry_q[i].mode == key_mode_i
          && entry_q[i].vmid == key_vmid_i
          && (!USE_ASID || entry_q[i].glb || entry_q[i].asid == key_asid_i)
          && ((key_prefix_i ^ entry_q[i].prefix) & prefix_mask(entry_q[i].level)) == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Matches by level, and the deepest
  // ---------------------------------------------------------------------------
  // Only the non-leaf levels 1 to TOP_LEVEL are ever filled
  always_comb begin
    level_match = '0;
    match_level = '0;
    for (int unsigned level = 1; level <= TOP_LEVEL; level++) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        level_match[level][i] = match[i] && entry_q[i].level == LVL_W'(level);
      end
      match_level[level] = level_match[level] != '0;
    end
  end

  always_comb begin
    deepest_level = '0;
    for (int level = TOP_LEVEL; level >= 1; level--) begin
      if (match_level[level]) begin
        deepest_level = LVL_W'(level);
      end
    end
  end

  // Each entry checks for a match at a deeper level, so that no level index
  // is decoded on the way to the registers
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      deeper[i] = '0;
      for (int unsigned level = 1; level < TOP_LEVEL; level++) begin
        deeper[i][level] = LVL_W'(level) < entry_q[i].level;
      end
      deepest[i] = match[i] && (deeper[i] & match_level) == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_match_q   <= '0;
      deepest_level_q <= '0;
      deepest_q       <= '0;
    end else if (lookup_i) begin
      level_match_q   <= level_match;
      deepest_level_q <= deepest_level;
      deepest_q       <= deepest;
    end
  end

  // ===========================================================================
  // S2 read of the chosen entry
  // ===========================================================================

  // An entry rewritten or cleared since the compare no longer counts. When
  // the deepest ones are all gone, the lookup misses rather than fall back to
  // a deeper level, which keeps the level select out of S2. The level and
  // the hit levels come from S1 registers, so no entry's level is read here.
  // Duplicates are possible after a fill race, so the lowest index wins.
  assign alive        = valid_q & ~written_q;
  assign deepest_live = deepest_q & alive;

  pt_prefix_or #(
      .N(ENTRIES)
  ) u_live_below (
      .bits_i (deepest_live),
      .below_o(live_below)
  );

  assign chosen       = deepest_live & ~live_below;

  always_comb begin
    for (int unsigned level = 0; level < LEVELS; level++) begin
      level_hit_o[level] = (level_match_q[level] & alive) != '0;
    end
  end

  always_comb begin
    hit_o       = deepest_live != '0;
    hit_level_o = hit_o ? deepest_level_q : '0;
    hit_glb_o   = 1'b0;
    hit_data_o  = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      hit_glb_o |= chosen[i] && entry_q[i].glb;
      hit_data_o |= chosen[i] ? entry_q[i].data : '0;
    end
  end

  // ===========================================================================
  // Victim: first free entry of the mask, else round-robin inside it
  // ===========================================================================
  // The first free entry is found by a prefix OR rather than a carry chain,
  // and the victim sets the valid and written bits without an index. A full
  // mask gives up an entry of the fill's own level or above where it holds
  // one, so that the pointers nearest the leaves outlast the upper ones. Each
  // entry keeps its level also as a thermometer code, and the round-robin
  // pick is made for every fill level from registers alone. The fill's level
  // then selects one of those picks, so it reaches the entries' enables
  // through one AND-OR. Each pick's pool is the first non-empty one of the
  // upper entries past the pointer, the upper entries, the mask past the
  // pointer and the mask.
  assign free_in_mask = fill_mask_i & ~valid_q;
  assign rr_advance   = fill_write && free_in_mask == '0;
  assign mask_above   = fill_mask_i & rr_above_q;

  always_comb begin
    for (int unsigned level = 1; level <= TOP_LEVEL; level++) begin
      logic [ENTRIES-1:0] upper;
      logic [ENTRIES-1:0] upper_above;
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        upper[i] = fill_mask_i[i] && valid_q[i] && level_ge_q[i][level];
      end
      upper_above = upper & rr_above_q;
      level_pool[level] = upper_above != '0 ? upper_above
          : upper != '0 ? upper : mask_above != '0 ? mask_above : fill_mask_i;
    end
  end

  for (genvar level = 1; level <= TOP_LEVEL; level++) begin : g_level_pick
    pt_prefix_or #(
        .N(ENTRIES)
    ) u_below (
        .bits_i (level_pool[level]),
        .below_o(level_below[level])
    );
  end

  always_comb begin
    for (int unsigned level = 1; level <= TOP_LEVEL; level++) begin
      fill_level_pick[level] = fill_level_i == LVL_W'(level);
    end
    rr_grant    = '0;
    evict_below = '0;
    for (int unsigned level = 1; level <= TOP_LEVEL; level++) begin
      rr_grant    |= fill_level_pick[level] ? level_pool[level] & ~level_below[level] : '0;
      evict_below |= fill_level_pick[level] ? level_below[level] : '0;
    end
  end

  // The pointer is the mask of the entries above the last round-robin victim
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_above_q <= '0;
    end else if (rr_advance) begin
      rr_above_q <= evict_below;
    end
  end

  pt_prefix_or #(
      .N(ENTRIES)
  ) u_free_below (
      .bits_i (free_in_mask),
      .below_o(free_below)
  );

  assign victim = free_in_mask != '0 ? free_in_mask & ~free_below : rr_grant;

  assign fill_write = fill_valid_i && fill_mask_i != '0;

  // Every free entry loads the fill with the victim, which keeps the first
  // free select off the enables of the wide fields. A free entry is never
  // matched, so the extra copies are harmless.
  assign load = fill_write ? ~valid_q | (free_in_mask == '0 ? rr_grant : '0) : '0;

  // ===========================================================================
  // Root tag equality by slot
  // ===========================================================================
  // Each entry keeps one bit per walk slot, set while its root tag equals
  // that of the slot's walk, so that S1 reads one bit instead of the tag. A
  // loading entry forms its bits against every slot. In the cycle after a
  // slot takes a walk, every other entry forms its bit of that slot against
  // the walk's registered tag, which keeps the acceptance select off the
  // compare. The walk's first lookup comes one cycle later.
  always_comb begin
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      fill_slot_same[s] = fill_root_i == slot_root_i[s];
    end
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      entry_new_same[i] = entry_q[i].root == new_root_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
        if (load[i]) begin
          same_root_q[i][s] <= fill_slot_same[s];
        end else if (new_pick_i[s]) begin
          same_root_q[i][s] <= entry_new_same[i];
        end
      end
    end
  end

  // ===========================================================================
  // Invalidation
  // ===========================================================================
  // No root is compared, so an action also clears the covered entries that
  // walks of harts outside its targets have filled.
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      kill[i] = purge_valid_i && valid_q[i] && (purge_all_i
          || ((!purge_virt_care_i || entry_q[i].virt == purge_virt_i)
          && (!purge_vmid_care_i || entry_q[i].vmid == purge_vmid_i)
          && (!purge_asid_care_i || (!entry_q[i].glb && entry_q[i].asid == purge_asid_i))));
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      written_q <= '0;
    end else begin
      valid_q   <= valid_q & ~kill;
      written_q <= '0;
      if (fill_write) begin
        valid_q   <= (valid_q & ~kill) | victim;
        written_q <= victim;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      if (load[i]) begin
        entry_q[i].virt   <= fill_virt_i;
        entry_q[i].mode   <= fill_mode_i;
        entry_q[i].vmid   <= fill_vmid_i;
        entry_q[i].asid   <= fill_asid_i;
        entry_q[i].root   <= fill_root_i;
        entry_q[i].glb    <= fill_glb_i;
        entry_q[i].level  <= fill_level_i;
        entry_q[i].prefix <= fill_prefix_i & prefix_mask(fill_level_i);
        entry_q[i].data   <= fill_data_i;
        for (int unsigned level = 0; level < LEVELS; level++) begin
          level_ge_q[i][level] <= fill_level_i >= LVL_W'(level);
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `PT_ASSERT(pwc_no_fill_during_purge, !(fill_valid_i && purge_valid_i))
  `PT_ASSERT(pwc_fill_level_nonleaf,
             fill_valid_i |-> fill_level_i != '0 && fill_level_i <= LVL_W'(TOP_LEVEL))
  `PT_ASSERT_ONEHOT0(pwc_victim_onehot, victim)
  `PT_ASSERT_KNOWN(pwc_fill_root_known, fill_write ? fill_root_i : '0)
  `PT_ASSERT(pwc_victim_in_mask, fill_write |-> (victim & ~fill_mask_i) == '0)
  `PT_ASSERT(pwc_victim_loads,
             fill_write |-> (victim & ~load) == '0 && (load & valid_q & ~victim) == '0)
  `PT_ASSERT_KNOWN(pwc_match_known, level_match_q)
  `PT_ASSERT(pwc_deepest_matched, deepest_q == level_match_q[deepest_level_q])
`ifdef PT_ASSERTIONS_ON
  // The thermometer code of every valid entry agrees with its level
  logic [ENTRIES-1:0] level_code_bad;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      level_code_bad[i] = 1'b0;
      for (int unsigned level = 0; level < LEVELS; level++) begin
        level_code_bad[i] |= valid_q[i] && level_ge_q[i][level] != (entry_q[i].level >= LVL_W'(level));
      end
    end
  end
`endif

  `PT_ASSERT(pwc_level_code, level_code_bad == '0)
  `PT_ASSERT_ONEHOT0(pwc_new_pick_onehot, new_pick_i)
  `PT_ASSERT_KNOWN(pwc_new_root_known, new_pick_i != '0 ? new_root_i : '0)

endmodule
