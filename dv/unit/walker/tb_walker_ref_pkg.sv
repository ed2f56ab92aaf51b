// =============================================================================
// tb_walker_ref_pkg.sv : sparse memory, table builder and reference walk
// =============================================================================

package tb_walker_ref_pkg;

  import pt_cfg_pkg::*;
  import pt_pkg::*;

  typedef logic [PA_W-1:0] addr_t;

  // A guest physical address keeps all 64 bits, as a guest-page fault reports
  typedef logic [63:0] gaddr_t;

  // PTE bits
  localparam logic [63:0] V = 64'h01;
  localparam logic [63:0] R = 64'h02;
  localparam logic [63:0] W = 64'h04;
  localparam logic [63:0] X = 64'h08;
  localparam logic [63:0] U = 64'h10;
  localparam logic [63:0] G = 64'h20;
  localparam logic [63:0] A = 64'h40;
  localparam logic [63:0] D = 64'h80;

  // Guest table pages sit at this host offset from their GPA
  localparam addr_t GUEST_TABLE_OFS = 56'h40_0000_0000;

  // ===========================================================================
  // Sparse memory
  // ===========================================================================
  logic [63:0] mem[addr_t];
  bit err_word[addr_t];
  bit race_word[addr_t];

  addr_t host_next;
  addr_t guest_next;
  addr_t guest_data_next;

  function automatic addr_t word(input addr_t a);
    return {a[PA_W-1:3], 3'b000};
  endfunction

  function automatic logic [63:0] rd(input addr_t a);
    return mem.exists(word(a)) ? mem[word(a)] : 64'h0;
  endfunction

  function automatic void wr(input addr_t a, input logic [63:0] v);
    mem[word(a)] = v;
  endfunction

  function automatic void mem_reset();
    mem.delete();
    err_word.delete();
    race_word.delete();
    host_next       = 56'h0_8000_0000;
    guest_next      = 56'h0_1000_0000;
    guest_data_next = 56'h80_0000_0000;
  endfunction

  // Host page (pages of 4 KiB, aligned to align pages)
  function automatic logic [PPN_W-1:0] alloc_host(input int unsigned pages,
                                                  input int unsigned align);
    addr_t a;
    a = host_next;
    while ((a >> 12) % align != 0) begin
      a += 56'h1000;
    end
    host_next = a + 56'h1000 * pages;
    return PPN_W'(a >> 12);
  endfunction

  // ===========================================================================
  // Table builder
  // ===========================================================================
  function automatic int top_of(input pt_mode_e mode);
    return mode == MODE_SV39 ? 2 : mode == MODE_SV48 ? 3 : 4;
  endfunction

  function automatic logic [63:0] pte(input logic [PPN_W-1:0] ppn, input logic [63:0] flags);
    return (64'(ppn) << 10) | flags;
  endfunction

  // G-stage: map the page of gpa at level to host ppn
  function automatic void map_g(input logic [PPN_W-1:0] root, input pt_mode_e mode,
                                input gaddr_t gpa, input logic [PPN_W-1:0] ppn, input int level,
                                input logic [63:0] flags);
    addr_t        table_pa;
    addr_t        slot;
    logic  [63:0] entry;
    int           top;
    top      = top_of(mode);
    table_pa = addr_t'(root) << 12;
    for (int i = top; i >= level; i--) begin
      int unsigned index;
      index = (gpa >> (12 + 9 * i)) & (i == top ? 32'h7ff : 32'h1ff);
      slot  = table_pa + addr_t'(index * 8);
      if (i == level) begin
        wr(slot, pte(ppn, flags));
      end else begin
        entry = rd(slot);
        if (!entry[0] || entry[3:1] != 3'b000) begin
          entry = pte(alloc_host(1, 1), V);
          wr(slot, entry);
        end
        table_pa = addr_t'(entry[53:10]) << 12;
      end
    end
  endfunction

  // Guest page of a VS table, mapped by the G-stage at a fixed host offset
  function automatic logic [PPN_W-1:0] alloc_guest(input logic [PPN_W-1:0] g_root,
                                                   input pt_mode_e g_mode);
    addr_t gpa;
    gpa        = guest_next;
    guest_next = guest_next + 56'h1000;
    if (g_mode != MODE_BARE) begin
      map_g(g_root, g_mode, gpa, PPN_W'((gpa + GUEST_TABLE_OFS) >> 12), 0, V | R | W | U | A | D);
      return PPN_W'(gpa >> 12);
    end
    return PPN_W'((gpa + GUEST_TABLE_OFS) >> 12);
  endfunction

  function automatic addr_t guest_host(input addr_t gpa, input logic virt, input pt_mode_e g_mode);
    return virt && g_mode != MODE_BARE ? gpa + GUEST_TABLE_OFS : gpa;
  endfunction

  // First stage: map the page of va at level to ppn. With virt set the
  // tables are guest pages.
  function automatic void map_s(input logic [PPN_W-1:0] root, input pt_mode_e mode,
                                input logic virt, input logic [PPN_W-1:0] g_root,
                                input pt_mode_e g_mode, input logic [63:0] va,
                                input logic [PPN_W-1:0] ppn, input int level,
                                input logic [63:0] flags, input logic [63:0] table_flags);
    addr_t        table_a;
    addr_t        slot;
    logic  [63:0] entry;
    table_a = addr_t'(root) << 12;
    for (int i = top_of(mode); i >= level; i--) begin
      slot = table_a + addr_t'(((va >> (12 + 9 * i)) & 64'h1ff) * 8);
      if (i == level) begin
        wr(guest_host(slot, virt, g_mode), pte(ppn, flags));
      end else begin
        entry = rd(guest_host(slot, virt, g_mode));
        if (!entry[0] || entry[3:1] != 3'b000) begin
          entry = pte(virt ? alloc_guest(g_root, g_mode) : alloc_host(1, 1), V | table_flags);
          wr(guest_host(slot, virt, g_mode), entry);
        end
        table_a = addr_t'(entry[53:10]) << 12;
      end
    end
  endfunction

  // Address of the PTE that maps va at a level (first stage, host address)
  function automatic addr_t find_s(input logic [PPN_W-1:0] root, input pt_mode_e mode,
                                   input logic virt, input pt_mode_e g_mode, input logic [63:0] va,
                                   input int level);
    addr_t        table_a;
    addr_t        slot;
    logic  [63:0] entry;
    table_a = addr_t'(root) << 12;
    slot    = '0;
    for (int i = top_of(mode); i >= level; i--) begin
      slot    = guest_host(table_a + addr_t'(((va >> (12 + 9 * i)) & 64'h1ff) * 8), virt, g_mode);
      entry   = rd(slot);
      table_a = addr_t'(entry[53:10]) << 12;
    end
    return slot;
  endfunction

  // ===========================================================================
  // Reference walk, written from the privileged architecture
  // ===========================================================================
  typedef struct {
    bit          fault;
    pt_fault_e   kind;
    bit          dep;
    bit          implicit;
    gaddr_t      gpa;
    addr_t       pa;
    int          level;
    logic [63:0] leaf;
    bit          ad_missing;
  } stage_t;

  typedef struct {
    pt_result_e         result;
    pt_fault_e          kind;
    bit                 dep;
    bit                 implicit;
    gaddr_t             gpa;
    pt_pgsize_e         size;
    logic [PPN_W-1:0]   ppn;
    logic [VPN_W-1:0]   vpn;
    pt_perm_t           perm;
    pt_gperm_t          gperm;
    bit                 glb;
    bit                 vs_bare;
    bit                 frag;
    bit                 gbig;
    logic [GHASH_W-1:0] ghash;
    bit                 ad_missing;
  } expect_t;

  // G-stage kinds of access
  typedef enum int {
    GA_FETCH,
    GA_LOAD,
    GA_STORE,
    GA_PTE_READ,
    GA_PTE_WRITE
  } gaccess_e;

  // Guest physical address width of a G-stage mode
  function automatic int g_width(input pt_mode_e mode);
    return mode == MODE_SV39 ? 41 : mode == MODE_SV48 ? 50 : 59;
  endfunction

  function automatic stage_t guest_fault(input bit dep, input gaddr_t gpa);
    stage_t s;
    s       = '{kind: FLT_PAGE, default: 0};
    s.fault = 1;
    s.kind  = FLT_GUEST;
    s.dep   = dep;
    s.gpa   = gpa;
    return s;
  endfunction

  function automatic stage_t g_translate(input pt_walk_req_t req, input gaddr_t gpa,
                                         input gaccess_e kind);
    stage_t          s;
    pt_wctx_t        ctx;
    addr_t           table_pa;
    logic     [63:0] e;
    int              top;
    int              i;
    int              width;
    bit              store_like;
    bit              ok;
    ctx = req.ctx;
    s   = '{kind: FLT_PAGE, default: 0};
    if (ctx.g_mode == MODE_BARE) begin
      s.pa    = addr_t'(gpa);
      s.level = 99;
      return s;
    end
    top   = top_of(ctx.g_mode);
    width = g_width(ctx.g_mode);
    if ((gpa >> width) != 0) begin
      return guest_fault(0, gpa);
    end
    table_pa = addr_t'(ctx.g_root) << 12;
    i        = top;
    forever begin
      addr_t slot;
      slot = table_pa + addr_t'(((gpa >> (12 + 9 * i)) & (i == top ? 64'h7ff : 64'h1ff)) * 8);
      if (err_word.exists(word(slot))) begin
        s       = '{kind: FLT_PAGE, default: 0};
        s.fault = 1;
        s.kind  = FLT_ACCESS;
        return s;
      end
      e = rd(slot);
      if (!e[0] || (!e[1] && e[2]) || e[63:54] != 0) begin
        return guest_fault(0, gpa);
      end
      if (e[1] || e[3]) begin
        break;
      end
      if (e[7] || e[6] || e[4] || i == 0) begin
        return guest_fault(0, gpa);
      end
      i        = i - 1;
      table_pa = addr_t'(e[53:10]) << 12;
    end

    // Leaf at level i
    if (!e[4]) begin
      return guest_fault(0, gpa);
    end
    if ((e[53:10] & ((44'h1 << (9 * i)) - 1)) != 0) begin
      return guest_fault(0, gpa);
    end
    store_like = kind == GA_STORE || kind == GA_PTE_WRITE;
    case (kind)
      GA_FETCH:     ok = e[3];
      GA_STORE:     ok = e[2];
      GA_PTE_WRITE: ok = e[2];
      GA_PTE_READ:  ok = e[1] || (ctx.g_mxr && e[3]);
      default:      ok = req.hlvx ? e[3] : (e[1] || (ctx.g_mxr && e[3]));
    endcase
    if (!ok) begin
      return guest_fault(kind != GA_PTE_READ, gpa);
    end
    if (!e[6] || (store_like && !e[7])) begin
      if (!ctx.g_adue) begin
        return guest_fault(kind != GA_PTE_READ, gpa);
      end
      s.ad_missing = 1;
    end
    s.level = i;
    s.leaf = e;
    s.pa    = ((addr_t'(e[53:10]) << 12) & ~((addr_t'(1) << (12 + 9 * i)) - 1))
        | addr_t'(gpa & ((64'h1 << (12 + 9 * i)) - 1));
    return s;
  endfunction

  function automatic expect_t ref_walk(input pt_walk_req_t req);
    expect_t         x;
    pt_wctx_t        ctx;
    logic     [63:0] va;
    addr_t           table_a;
    addr_t           slot_gpa;
    addr_t           slot_pa;
    gaddr_t          gpa;
    logic     [63:0] e;
    stage_t          gs;
    int              i;
    int              top;
    int              vs_level;
    int              size_level;
    bit              vs_bare;
    bit              glb;
    bit              ok;
    bit              user_ok;

    ctx      = req.ctx;
    x        = '{result: RES_FAULT, kind: FLT_PAGE, size: PG_4K, default: 0};
    x.result = RES_FAULT;
    va       = {req.vpn, 12'h000};
    vs_bare  = ctx.s_mode == MODE_BARE;
    glb      = 0;
    e        = '0;
    vs_level = 99;

    // First stage. With vsatp Bare the VA is the guest physical address,
    // checked against the G-stage width before any PTE is read.
    if (vs_bare) begin
      if (!ctx.virt) begin
        gpa = gaddr_t'(addr_t'(va));
      end else begin
        if (ctx.g_mode == MODE_BARE ? va[63:56] != 0 : (va >> g_width(ctx.g_mode)) != 0) begin
          x.kind = ctx.g_mode == MODE_BARE ? FLT_ACCESS : FLT_GUEST;
          x.gpa  = ctx.g_mode == MODE_BARE ? '0 : va;
          return x;
        end
        gpa = va;
      end
    end else begin
      top = top_of(ctx.s_mode);
      if ($signed(va) >>> (12 + 9 * top + 8) != 0 && $signed(va) >>> (12 + 9 * top + 8) != -1) begin
        x.kind = FLT_PAGE;
        return x;
      end
      table_a = addr_t'(ctx.s_root) << 12;
      i       = top;
      forever begin
        slot_gpa = table_a + addr_t'(((va >> (12 + 9 * i)) & 64'h1ff) * 8);
        slot_pa  = slot_gpa;
        if (ctx.virt) begin
          gs = g_translate(req, slot_gpa, GA_PTE_READ);
          if (gs.fault) begin
            x.kind     = gs.kind;
            x.dep      = gs.dep;
            x.implicit = gs.kind == FLT_GUEST;
            x.gpa      = gs.kind == FLT_GUEST ? slot_gpa : '0;
            return x;
          end
          x.ad_missing |= gs.ad_missing;
          slot_pa = gs.pa;
        end
        if (err_word.exists(word(slot_pa))) begin
          x.kind = FLT_ACCESS;
          return x;
        end
        e = rd(slot_pa);
        if (!e[0] || (!e[1] && e[2]) || e[63:54] != 0) begin
          x.kind = FLT_PAGE;
          return x;
        end
        glb |= e[5];
        if (e[1] || e[3]) begin
          break;
        end
        if (e[7] || e[6] || e[4] || i == 0) begin
          x.kind = FLT_PAGE;
          return x;
        end
        i       = i - 1;
        table_a = addr_t'(e[53:10]) << 12;
      end

      // Leaf checks in the order of the architecture
      if ((e[53:10] & ((44'h1 << (9 * i)) - 1)) != 0) begin
        x.kind = FLT_PAGE;
        return x;
      end
      if (req.priv_u) begin
        user_ok = e[4];
      end else begin
        user_ok = !e[4] || (ctx.sum && req.access != ACC_FETCH);
      end
      case (req.access)
        ACC_FETCH: ok = e[3];
        ACC_STORE: ok = e[2];
        default:   ok = req.hlvx ? e[3] : (e[1] || (ctx.mxr && e[3]));
      endcase
      if (!ok || !user_ok) begin
        x.kind = FLT_PAGE;
        x.dep  = 1;
        return x;
      end
      if (!e[6] || (req.access == ACC_STORE && !e[7])) begin
        if (!ctx.adue) begin
          x.kind = FLT_PAGE;
          x.dep  = 1;
          return x;
        end
        // The update is a guest write of the PTE
        if (ctx.virt) begin
          gs = g_translate(req, slot_gpa, GA_PTE_WRITE);
          if (gs.fault) begin
            x.kind     = gs.kind;
            x.dep      = 1;
            x.implicit = gs.kind == FLT_GUEST;
            x.gpa      = gs.kind == FLT_GUEST ? slot_gpa : '0;
            return x;
          end
          x.ad_missing |= gs.ad_missing;
        end
        x.ad_missing = 1;
      end
      vs_level = i;
      gpa = ((gaddr_t'(e[53:10]) << 12) & ~((64'h1 << (12 + 9 * i)) - 1))
          | (va & ((64'h1 << (12 + 9 * i)) - 1));
    end

    // G-stage of the data page
    gs.level = 99;
    gs.pa    = addr_t'(gpa);
    gs.leaf  = '0;
    if (ctx.virt) begin
      gs = g_translate(
          req,
          {
            gpa[63:12], 12'h000
          },
          req.access == ACC_FETCH ? GA_FETCH : req.access == ACC_STORE ? GA_STORE : GA_LOAD
      );
      // Reached only after the VS leaf passed this access's checks
      if (gs.fault) begin
        x.kind     = gs.kind;
        x.dep      = 1;
        x.implicit = 0;
        x.gpa      = gs.kind == FLT_GUEST ? {gpa[63:12], 12'h000} : '0;
        return x;
      end
      x.ad_missing |= gs.ad_missing;
    end

    // Leaf entry
    size_level = vs_level < gs.level ? vs_level : gs.level;
    if (size_level == 99) begin
      size_level = 0;
    end
    x.result = RES_LEAF;
    x.size   = size_level == 0 ? PG_4K : size_level == 1 ? PG_2M : size_level == 2 ? PG_1G
             : size_level == 3 ? PG_512G : PG_256T;
    x.ppn = PPN_W'(gs.pa >> (12 + 9 * size_level)) << (9 * size_level);
    x.vpn = VPN_W'(req.vpn >> (9 * size_level)) << (9 * size_level);
    x.frag = !vs_bare && vs_level > size_level;
    x.glb = ctx.virt && vs_bare ? 1 : glb;
    x.vs_bare = ctx.virt && vs_bare;
    // A guest with vsatp Bare has no VS-stage permissions to check
    if (vs_bare && ctx.virt) begin
      x.perm = '1;
    end else if (vs_bare) begin
      x.perm = '{r: 1, w: 1, x: 1, u: req.priv_u, d: 1};
    end else begin
      x.perm = '{r: e[1], w: e[2], x: e[3], u: e[4], d: e[7] || req.access == ACC_STORE};
    end
    if (!ctx.virt || ctx.g_mode == MODE_BARE) begin
      x.gperm = '1;
    end else begin
      x.gperm = '{
          r: gs.leaf[1],
          w: gs.leaf[2],
          x: gs.leaf[3],
          d: gs.leaf[7] || req.access == ACC_STORE
      };
    end
    // The guest hash names one 2 MiB frame, so a larger G-stage page goes with every GPA action
    x.gbig  = ctx.virt && (ctx.g_mode == MODE_BARE || gs.level >= 2 || gs.level > size_level);
    x.ghash = ctx.virt ? pt_ghash(FULL_VPN_W'(gpa >> 12)) : '0;
    return x;
  endfunction

  // PTE reads of a walk whose every non-leaf level hits a walk cache. Only
  // the leaf of each paged stage is read.
  function automatic int unsigned leaf_reads(input pt_wctx_t ctx);
    if (!ctx.virt) begin
      return 1;
    end
    return int'(ctx.s_mode != MODE_BARE) + int'(ctx.g_mode != MODE_BARE);
  endfunction

endpackage
