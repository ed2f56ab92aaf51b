// =============================================================================
// pt_l2tlb_pkg.sv : L2 slice entry, pipeline op and helpers
// =============================================================================

package pt_l2tlb_pkg;

  import pt_cfg_pkg::*;
  import pt_pkg::*;

  // ---------------------------------------------------------------------------
  // Array geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned SET_W = $clog2(L2_SETS);
  localparam int unsigned SP_SET_W = $clog2(L2_SP_SETS);
  localparam int unsigned WAY_W = $clog2(L2_WAYS);
  localparam int unsigned MID_WAYS = L2_SP_WAYS - 1;
  localparam int unsigned BIG_WAY = L2_SP_WAYS - 1;
  localparam int unsigned ALL_WAYS = L2_WAYS + L2_SP_WAYS;
  localparam int unsigned ALL_WAY_W = $clog2(ALL_WAYS);

  // Way numbering across both arrays: 4 KiB ways first, then the superpage ways
  localparam int unsigned SP_BASE = L2_WAYS;
  localparam int unsigned BIG_INDEX = L2_WAYS + BIG_WAY;

  // VPN bit where each array's set index starts
  localparam int unsigned MID_LSB = 9;
  localparam int unsigned BIG_LSB = 18;

  // Stored VPN bits above the 4 KiB set index; superpage entries compare fewer
  localparam int unsigned ETAG_W = VPN_W - SET_W;
  localparam int unsigned MID_TAG_LSB = MID_LSB + SP_SET_W - SET_W;
  localparam int unsigned BIG_TAG_LSB = BIG_LSB + SP_SET_W - SET_W;

  // ADDR actions held by the purge engine at once
  localparam int unsigned PROBE_CTX = 2;

  localparam int unsigned PLRU_W = L2_WAYS - 1;
  localparam int unsigned MID_PLRU_W = 2;

  // ---------------------------------------------------------------------------
  // Entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ETAG_W-1:0]  tag;
    logic [ASID_W-1:0]  asid;
    logic [VMID_W-1:0]  vmid;
    logic               glb;
    logic               virt;
    logic               vs_bare;
    logic [PPN_W-1:0]   ppn;
    pt_perm_t           perm;
    pt_gperm_t          gperm;
    logic               frag;
    logic               gbig;
    logic [GHASH_W-1:0] ghash;
    logic [1:0]         parity;
  } pt_l2_entry_t;

  // RAM word: the entry without the fields kept in flops beside it
  typedef struct packed {
    logic [ETAG_W-1:0] tag;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
    logic              vs_bare;
    logic [PPN_W-1:0]  ppn;
    pt_perm_t          perm;
    pt_gperm_t         gperm;
    logic [1:0]        parity;
  } pt_l2_word_t;

  // Flop fields, beside the valid bit
  typedef struct packed {
    logic               glb;
    logic               virt;
    logic               frag;
    logic               gbig;
    logic [GHASH_W-1:0] ghash;
  } pt_l2_mark_t;

  localparam int unsigned WORD_W = $bits(pt_l2_word_t);

  // Array that a fill writes
  typedef enum logic [1:0] {
    ARR_4K  = 2'd0,
    ARR_MID = 2'd1,
    ARR_BIG = 2'd2
  } pt_l2_array_e;

  // ---------------------------------------------------------------------------
  // Pipeline op
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_LOOKUP = 3'd1,
    OP_FILL   = 3'd2,
    OP_PROBE  = 3'd3,
    OP_SWEEP  = 3'd4
  } pt_l2_op_e;

  typedef struct packed {
    pt_l2_op_e              kind;
    logic                   port_d;
    logic [SET_W-1:0]       set;
    logic [SP_SET_W-1:0]    mid_set;
    logic [SP_SET_W-1:0]    big_set;
    // lookup: the miss; fill: the MSHR's page and context
    pt_miss_req_t           miss;
    // fill only
    logic [MSHR_ID_W-1:0]   mshr;
    pt_l2_array_e           target;
    logic                   writes;
    // probe only
    logic                   probe_carry;
    logic                   probe_second;
    logic                   probe_ctx;
    // probe and sweep
    logic                   sp_enable;
    logic                   last;
    logic [SWEEP_SLOTS-1:0] sweep_last;
  } pt_l2_op_t;

  // ---------------------------------------------------------------------------
  // Purge compare state, held while its steps are in the pipeline
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                     scope_vs;
    logic                     use_asid;
    logic [ASID_W-1:0]        asid;
    logic [VMID_W-1:0]        vmid;
    // tags of the first page's 256-page block and the next two
    logic [ETAG_W-1:0]        tag_base;
    logic [ETAG_W-1:0]        tag_next;
    logic [ETAG_W-1:0]        tag_after;
    // 2 MiB and 1 GiB frames of the first and last page
    logic [VPN_W-MID_LSB-1:0] mid_first;
    logic [VPN_W-MID_LSB-1:0] mid_last;
    logic [VPN_W-BIG_LSB-1:0] big_first;
    logic [VPN_W-BIG_LSB-1:0] big_last;
  } pt_l2_probe_t;

  typedef struct packed {
    logic              valid;
    pt_sd_kind_e       kind;
    logic              scope_vs;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
  } pt_l2_sweep_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // The entry's own parity field is not part of the sum
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [1:0] entry_parity(input pt_l2_entry_t entry);
    logic [1:0] parity;
    parity[0] = ^{entry.tag, entry.asid, entry.vmid, entry.glb, entry.virt, entry.vs_bare};
    parity[1] = ^{entry.ppn, entry.perm, entry.gperm, entry.frag, entry.gbig, entry.ghash};
    return parity;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  function automatic pt_l2_word_t entry_word(input pt_l2_entry_t entry);
    pt_l2_word_t word;
    word.tag     = entry.tag;
    word.asid    = entry.asid;
    word.vmid    = entry.vmid;
    word.vs_bare = entry.vs_bare;
    word.ppn     = entry.ppn;
    word.perm    = entry.perm;
    word.gperm   = entry.gperm;
    word.parity  = entry.parity;
    return word;
  endfunction

  function automatic pt_l2_mark_t entry_marks(input pt_l2_entry_t entry);
    pt_l2_mark_t mark;
    mark.glb   = entry.glb;
    mark.virt  = entry.virt;
    mark.frag  = entry.frag;
    mark.gbig  = entry.gbig;
    mark.ghash = entry.ghash;
    return mark;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic pt_l2_entry_t entry_join(input pt_l2_word_t word, input pt_l2_mark_t mark);
    pt_l2_entry_t entry;
    entry.tag     = word.tag;
    entry.asid    = word.asid;
    entry.vmid    = word.vmid;
    entry.glb     = mark.glb;
    entry.virt    = mark.virt;
    entry.vs_bare = word.vs_bare;
    entry.ppn     = word.ppn;
    entry.perm    = word.perm;
    entry.gperm   = word.gperm;
    entry.frag    = mark.frag;
    entry.gbig    = mark.gbig;
    entry.ghash   = mark.ghash;
    entry.parity  = word.parity;
    return entry;
  endfunction

  function automatic pt_l2_array_e fill_target(input pt_pgsize_e size);
    unique case (size)
      PG_4K:   return ARR_4K;
      PG_2M:   return ARR_MID;
      default: return ARR_BIG;
    endcase
  endfunction

  // Tree PLRU over 8 ways; node 0 is the root, bit set means the victim is right
  function automatic logic [WAY_W-1:0] plru8_victim(input logic [PLRU_W-1:0] tree);
    logic [WAY_W-1:0] way;
    logic [      1:0] middle;
    logic [      3:0] bottom;
    // Nodes 1-2 and 3-6, each level indexed by the path above it
    middle = tree[2:1];
    bottom = tree[6:3];
    way[2] = tree[0];
    way[1] = middle[way[2]];
    way[0] = bottom[way[2:1]];
    return way;
  endfunction

  function automatic logic [PLRU_W-1:0] plru8_touch(input logic [PLRU_W-1:0] tree,
                                                    input logic [WAY_W-1:0] way);
    logic        [PLRU_W-1:0] next;
    int unsigned              node;
    next = tree;
    node = 0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      next[node] = !way[WAY_W-1-level];
      node = 2 * node + 1 + int'(way[WAY_W-1-level]);
    end
    return next;
  endfunction

  // Three 2 MiB ways: bit 1 picks way 2 over the pair, bit 0 way 1 over way 0
  function automatic logic [1:0] plru3_victim(input logic [MID_PLRU_W-1:0] tree);
    return tree[1] ? 2'd2 : {1'b0, tree[0]};
  endfunction

  function automatic logic [MID_PLRU_W-1:0] plru3_touch(input logic [MID_PLRU_W-1:0] tree,
                                                        input logic [1:0] way);
    logic [MID_PLRU_W-1:0] next;
    next = tree;
    if (way == 2'd2) begin
      next[1] = 1'b0;
    end else begin
      next[1] = 1'b1;
      next[0] = !way[0];
    end
    return next;
  endfunction

  // Lowest set bit as an index
  function automatic logic [ALL_WAY_W-1:0] first_way(input logic [ALL_WAYS-1:0] ways);
    logic [ALL_WAY_W-1:0] index;
    index = '0;
    for (int i = ALL_WAYS - 1; i >= 0; i--) begin
      if (ways[i]) begin
        index = ALL_WAY_W'(i);
      end
    end
    return index;
  endfunction

endpackage
