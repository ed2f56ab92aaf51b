// =============================================================================
// tb_l1tlb_model_pkg.sv : page table and reference model of the L1 testbench
// =============================================================================

package tb_l1tlb_model_pkg;

  import pt_cfg_pkg::*;
  import pt_pkg::*;

  // verilog_format: off
  localparam int unsigned MAX_MAPS = 512;
  localparam int unsigned CONTEXTS = 8;
  // verilog_format: on

  // ===========================================================================
  // Random numbers, the same on every simulator
  // ===========================================================================
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic longint unsigned rnd64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  // Value in [0, n)
  function automatic int unsigned rnd(input int unsigned n);
    return int'(rnd64() % longint'(n));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // ===========================================================================
  // Translation contexts of the hart
  // ===========================================================================
  // 0: V=0 Sv48 ASID 1     1: V=0 Sv39 ASID 2     2: V=1 Sv48 over Sv48x4
  // 3: V=1 Sv39 over Sv39x4  4: V=0 Bare          5: V=1 Bare over Bare
  // 6: V=1 Bare over Sv48x4, a VMID of its own
  // 7: V=1 Sv48 over Sv48x4, the VMID and ASID of 6, at the same VAs
  typedef struct {
    bit        virt;
    pt_mode_e  s_mode;
    pt_mode_e  g_mode;
    bit [15:0] asid;
    bit [13:0] vmid;
  } tb_ctx_t;

  tb_ctx_t contexts[CONTEXTS];

  function automatic void init_contexts();
    contexts[0] = '{1'b0, MODE_SV48, MODE_BARE, 16'd1, 14'd0};
    contexts[1] = '{1'b0, MODE_SV39, MODE_BARE, 16'd2, 14'd0};
    contexts[2] = '{1'b1, MODE_SV48, MODE_SV48, 16'd3, 14'd5};
    contexts[3] = '{1'b1, MODE_SV39, MODE_SV39, 16'd3, 14'd6};
    contexts[4] = '{1'b0, MODE_BARE, MODE_BARE, 16'd4, 14'd0};
    contexts[5] = '{1'b1, MODE_BARE, MODE_BARE, 16'd0, 14'd9};
    contexts[6] = '{1'b1, MODE_BARE, MODE_SV48, 16'd0, 14'd7};
    contexts[7] = '{1'b1, MODE_SV48, MODE_SV48, 16'd0, 14'd7};
    // The NATIVE build has no V=1 and adds Sv57
    if (!HYP) begin
      contexts[2] = '{1'b0, MODE_SV57, MODE_BARE, 16'd3, 14'd0};
      contexts[3] = '{1'b0, MODE_SV39, MODE_BARE, 16'd5, 14'd0};
      contexts[5] = '{1'b0, MODE_BARE, MODE_BARE, 16'd6, 14'd0};
      contexts[6] = '{1'b0, MODE_SV57, MODE_BARE, 16'd7, 14'd0};
      contexts[7] = '{1'b0, MODE_SV48, MODE_BARE, 16'd8, 14'd0};
    end
  endfunction

  // A guest with vsatp Bare has no VS-stage checks and its own entries
  function automatic bit ctx_vs_bare(input int unsigned ctx);
    return contexts[ctx].virt && contexts[ctx].s_mode == MODE_BARE;
  endfunction

  // Effective request attributes, as the checks see them
  typedef struct {
    int unsigned        ctx;
    bit [63:0]          va;
    pt_access_e access;
    bit                 priv_u;
    bit                 hlvx;
    bit                 sum;
    bit                 mxr;
    bit                 g_mxr;
    bit                 adue;
    bit                 g_adue;
  } tb_req_t;

  function automatic logic [3:0] satp_field(input pt_mode_e mode);
    unique case (mode)
      MODE_SV39: return SATP_SV39;
      MODE_SV48: return SATP_SV48;
      MODE_SV57: return SATP_SV57;
      default:   return 4'd0;
    endcase
  endfunction

  // CSR view that gives the request its context and effective bits
  function automatic pt_hart_ctx_t make_csr(input tb_req_t r);
    pt_hart_ctx_t c;
    tb_ctx_t      x;
    x       = contexts[r.ctx];
    c       = '0;
    c.satp  = {satp_field(x.virt ? MODE_SV48 : x.s_mode), 16'd77, 44'h123};
    c.vsatp = {SATP_SV39, 16'd88, 44'h456};
    c.hgatp = {SATP_SV48, 2'b00, 14'd99, 44'h789};
    if (x.virt) begin
      c.vsatp = {satp_field(x.s_mode), x.asid, 44'h456};
      c.hgatp = {satp_field(x.g_mode), 2'b00, x.vmid, 44'h788};
      c.vsum  = r.sum;
      c.vmxr  = r.mxr;
      c.mxr   = r.g_mxr;
      c.hadue = r.adue;
      c.adue  = r.g_adue;
      c.sum   = rnd(2) == 1;
    end else begin
      c.satp[59:44] = x.asid;
      c.sum = r.sum;
      c.mxr = r.mxr;
      c.adue = r.adue;
      c.vsum = rnd(2) == 1;
      c.vmxr = rnd(2) == 1;
      c.hadue = rnd(2) == 1;
    end
    return c;
  endfunction

  // ===========================================================================
  // Page table of the model
  // ===========================================================================
  typedef struct {
    bit              valid;
    bit              virt;
    bit              vs_bare;
    bit [15:0]       asid;
    bit [13:0]       vmid;
    bit              glb;
    longint unsigned vpn;             // VA[63:12] of the page start
    int unsigned     size;            // 0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB, 4 256 TiB
    longint unsigned ppn;
    pt_perm_t        perm;
    pt_gperm_t       gperm;
    longint unsigned gppn;
    bit              frag;
    bit              gbig;
    bit              access_fault;
    bit              implicit_fault;
    longint unsigned implicit_gpa;
    pt_perm_t        clean_perm;      // before the model last set D
    pt_gperm_t       clean_gperm;
    int              dirtied;         // cycle D was set, or -1
    bit              stale_clean;     // D set by an answer that the L1 dropped
  } tb_map_t;

  tb_map_t maps[MAX_MAPS];
  int unsigned map_count = 0;
  int unsigned table_version = 0;

  function automatic longint unsigned pages_of(input int unsigned size);
    return 64'd1 << (9 * size);
  endfunction

  function automatic pt_perm_t random_perm();
    pt_perm_t    p;
    int unsigned pick;
    pick = rnd(6);
    unique case (pick)
      0:       p = '{r: 1, w: 0, x: 0, u: 0, d: 0};
      1:       p = '{r: 1, w: 1, x: 0, u: 0, d: 0};
      2:       p = '{r: 1, w: 0, x: 1, u: 0, d: 0};
      3:       p = '{r: 0, w: 0, x: 1, u: 0, d: 0};
      default: p = '{r: 1, w: 1, x: 1, u: 0, d: 0};
    endcase
    p.u = chance(50);
    p.d = chance(70);
    return p;
  endfunction

  function automatic pt_gperm_t random_gperm(input bit virt);
    pt_gperm_t g;
    g = '1;
    if (virt && chance(25)) begin
      g.r = chance(70);
      g.w = chance(60);
      g.x = chance(60);
      g.d = chance(60);
    end
    return g;
  endfunction

  function automatic void add_map(input int unsigned ctx, input longint unsigned vpn,
                                  input int unsigned size, input bit glb);
    tb_map_t m;
    tb_ctx_t x;
    x = contexts[ctx];
    m.valid = 1'b1;
    m.virt = x.virt;
    m.vs_bare = ctx_vs_bare(ctx);
    m.asid = x.asid;
    m.vmid = x.virt ? x.vmid : '0;
    m.glb = glb || m.vs_bare;
    m.vpn = vpn;
    m.size = size;
    m.ppn = (rnd64() & 64'hFFF_FFFF_FFFF) & ~(pages_of(size) - 1);
    m.perm = random_perm();
    m.gperm = random_gperm(x.virt);
    // A few guest pages lie above the G-stage width, up to the full 56 bits
    m.gppn = rnd64() & (chance(10) ? 64'hFFF_FFFF_FFFF : 64'h3_FFFF_FFFF) & ~(pages_of(size) - 1);
    if (x.s_mode == MODE_BARE) begin
      m.gppn = vpn;
    end
    m.frag = chance(15);
    m.gbig = x.virt && (size >= 2 || chance(20));
    m.access_fault = chance(3);
    m.implicit_fault = x.virt && x.s_mode != MODE_BARE && chance(4);
    m.implicit_gpa = rnd64() & 64'hFF_FFFF_FFFF_FFF8;
    m.dirtied = -1;
    m.stale_clean = 1'b0;
    maps[map_count] = m;
    map_count++;
  endfunction

  // Regions of each context: 4 KiB pages in two 2 MiB frames, then 2 MiB,
  // 1 GiB and 512 GiB pages (256 TiB in Sv57), and a few pages in the upper half
  function automatic void build_table();
    map_count = 0;
    for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
      tb_ctx_t         x;
      bit              narrow;
      longint unsigned base;
      x = contexts[ctx];
      if (x.s_mode == MODE_BARE && x.g_mode == MODE_BARE) begin
        continue;
      end
      narrow = x.s_mode == MODE_SV39 || (x.s_mode == MODE_BARE && x.g_mode == MODE_SV39);
      base   = narrow ? 64'h100_0000 : 64'h4000_0000;
      // The first Sv48 context also maps the first Sv39 pages, at the same VAs
      // under its own ASID
      if (ctx == 0) begin
        for (int unsigned page = 0; page < 4; page++) begin
          add_map(ctx, 64'h100_0000 + 64'(page) + 64'h1f0, 0, 1'b0);
        end
      end
      for (int unsigned page = 0; page < 24; page++) begin
        add_map(ctx, base + 64'(page) + 64'(page / 12) * 512 + 64'h1f0, 0, 1'b0);
      end
      base = narrow ? 64'h200_0000 : 64'h8000_0000;
      for (int unsigned page = 0; page < 6; page++) begin
        add_map(ctx, base + page * 512, 1, 1'b0);
      end
      base = narrow ? 64'h300_0000 : 64'hC000_0000;
      for (int unsigned page = 0; page < 3; page++) begin
        add_map(ctx, base + page * 262144, 2, 1'b0);
      end
      if (!narrow) begin
        add_map(ctx, 64'h2_0000_0000, 3, 1'b0);
        add_map(ctx, 64'h3_0000_0000, 3, 1'b0);
      end
      if (x.s_mode == MODE_SV57) begin
        add_map(ctx, 64'h10_0000_0000, 4, 1'b0);
      end
      if (x.s_mode != MODE_BARE) begin
        // Upper half, sign extended
        base = narrow ? 64'hF_FFFF_FFE0_0000 : 64'hF_FFFF_0000_0000;
        for (int unsigned page = 0; page < 4; page++) begin
          add_map(ctx, base + longint'(page), 0, 1'b0);
        end
      end
    end

    // Global pages of V=0, seen from both ASIDs, and of VMID 5
    for (int unsigned page = 0; page < 4; page++) begin
      add_map(0, 64'h380_0000 + longint'(page), 0, 1'b1);
    end
    add_map(0, 64'h380_0200, 1, 1'b1);
    for (int unsigned page = 0; page < 3; page++) begin
      add_map(2, 64'h7000_0000 + longint'(page), 0, 1'b1);
    end
  endfunction

  // ===========================================================================
  // Expected translation, written from the privileged architecture
  // ===========================================================================
  function automatic bit va_canonical(input tb_req_t r);
    tb_ctx_t x;
    x = contexts[r.ctx];
    if (x.s_mode == MODE_SV39) begin
      return r.va[63:38] == '0 || r.va[63:38] == '1;
    end else if (x.s_mode == MODE_SV48) begin
      return r.va[63:47] == '0 || r.va[63:47] == '1;
    end else if (x.s_mode == MODE_SV57) begin
      return r.va[63:56] == '0 || r.va[63:56] == '1;
    end else if (x.virt && x.g_mode == MODE_SV39) begin
      return r.va[63:41] == '0;
    end else if (x.virt && x.g_mode == MODE_SV48) begin
      return r.va[63:50] == '0;
    end else if (x.virt && x.g_mode == MODE_SV57) begin
      return r.va[63:59] == '0;
    end
    return 1'b1;
  endfunction

  // Table entry seen from a context
  function automatic bit map_in_ctx(input tb_map_t m, input int unsigned ctx);
    tb_ctx_t x;
    bit      bare;
    x    = contexts[ctx];
    bare = ctx_vs_bare(ctx);
    return m.valid && m.virt == x.virt && m.vs_bare == bare && (!x.virt || m.vmid == x.vmid)
        && (m.glb || m.asid == x.asid);
  endfunction

  function automatic int find_map(input tb_req_t r);
    longint unsigned vpn;
    vpn = 64'(r.va[63:12]);
    for (int unsigned index = 0; index < map_count; index++) begin
      tb_map_t m;
      m = maps[index];
      if (map_in_ctx(m, r.ctx) && (vpn >> (9 * m.size)) == (m.vpn >> (9 * m.size))) begin
        return int'(index);
      end
    end
    return -1;
  endfunction

  function automatic pt_exc_e cause_of(input pt_fault_e kind, input pt_access_e access);
    int unsigned code;
    unique case (kind)
      FLT_PAGE:  code = access == ACC_FETCH ? 12 : access == ACC_LOAD ? 13 : 15;
      FLT_GUEST: code = access == ACC_FETCH ? 20 : access == ACC_LOAD ? 21 : 23;
      default:   code = access == ACC_FETCH ? 1 : access == ACC_LOAD ? 5 : 7;
    endcase
    return pt_exc_e'(code);
  endfunction

  function automatic bit vs_allowed(input tb_req_t r, input pt_perm_t p);
    bit ok;
    unique case (r.access)
      ACC_FETCH: ok = p.x;
      ACC_LOAD:  ok = r.hlvx ? p.x : (p.r || (p.x && r.mxr));
      default:   ok = p.w;
    endcase
    if (p.u && !r.priv_u) begin
      ok &= r.access != ACC_FETCH && r.sum;
    end
    if (!p.u && r.priv_u) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic bit g_allowed(input tb_req_t r, input pt_gperm_t g);
    unique case (r.access)
      ACC_FETCH: return g.x;
      ACC_LOAD:  return r.hlvx ? g.x : (g.r || (g.x && r.g_mxr));
      default:   return g.w;
    endcase
  endfunction

  function automatic longint unsigned guest_addr(input tb_req_t r, input tb_map_t m);
    longint unsigned offset_pages;
    offset_pages = 64'(r.va[63:12]) - m.vpn;
    return ((m.gppn + offset_pages) << 12) | longint'(r.va[11:0]);
  endfunction

  function automatic pt_xlate_rsp_t fault_of(input tb_req_t r, input pt_fault_e kind,
                                             input longint unsigned tval2, input bit implicit);
    pt_xlate_rsp_t e;
    e          = '0;
    e.fault    = 1'b1;
    e.cause    = cause_of(kind, r.access);
    e.tval     = r.va;
    e.tval2    = tval2;
    e.implicit = implicit;
    return e;
  endfunction

  // A request may still see a page clean whose D bit the model set while it
  // was on its way, so the check also tries the clean copy from that time.
  bit use_clean = 1'b0;
  int clean_since;

  // Table entry and D update of the last leaf answer
  int answer_map = -1;
  bit answer_dirtied = 1'b0;

  function automatic pt_xlate_rsp_t expect_rsp(input tb_req_t r);
    pt_xlate_rsp_t e;
    tb_ctx_t       x;
    tb_map_t       m;
    int            index;
    bit            vs_ok;
    bit            g_ok;
    x = contexts[r.ctx];
    e = '0;
    if (x.s_mode == MODE_BARE && (!x.virt || x.g_mode == MODE_BARE)) begin
      e.paddr = r.va[55:0];
      return e;
    end
    if (!va_canonical(r)) begin
      return fault_of(r, FLT_PAGE, 0, 1'b0);
    end
    index = find_map(r);
    if (index < 0) begin
      return fault_of(r, FLT_PAGE, 0, 1'b0);
    end
    m = maps[index];
    if (use_clean && (m.dirtied >= clean_since || m.stale_clean)) begin
      m.perm  = m.clean_perm;
      m.gperm = m.clean_gperm;
    end
    if (m.access_fault) begin
      return fault_of(r, FLT_ACCESS, 0, 1'b0);
    end
    if (m.implicit_fault) begin
      return fault_of(r, FLT_GUEST, m.implicit_gpa >> 2, 1'b1);
    end
    vs_ok = m.vs_bare ||
        (vs_allowed(r, m.perm) && !(r.access == ACC_STORE && !m.perm.d && !r.adue));
    if (!vs_ok) begin
      return fault_of(r, FLT_PAGE, 0, 1'b0);
    end
    g_ok = g_allowed(r, m.gperm) && !(r.access == ACC_STORE && !m.gperm.d && !r.g_adue);
    if (x.virt && !g_ok) begin
      return fault_of(r, FLT_GUEST, guest_addr(r, m) >> 2, 1'b0);
    end
    e.paddr =
        56'(((m.ppn & ~(pages_of(m.size) - 1)) << 12) | (r.va & ((pages_of(m.size) << 12) - 1)));
    return e;
  endfunction

  function automatic bit same_rsp(input pt_xlate_rsp_t a, input pt_xlate_rsp_t b);
    return a.fault == b.fault && (a.fault ? (a.cause == b.cause && a.tval == b.tval
                                            && a.tval2 == b.tval2 && a.implicit == b.implicit)
                                          : a.paddr == b.paddr);
  endfunction

  // Answer for one miss, from the table as it is now
  function automatic pt_fill_t l2_answer(input pt_miss_req_t mr, input int unsigned retry_pct,
                                         input bit force_fault, input int unsigned now);
    pt_fill_t f;
    tb_req_t  r;
    tb_map_t  m;
    tb_ctx_t  x;
    int       index;
    bit       vs_ok;
    bit       g_ok;

    r.ctx = 0;
    for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (contexts[ctx].virt == mr.ctx.virt && contexts[ctx].asid == mr.ctx.asid
          && contexts[ctx].s_mode == mr.ctx.s_mode && contexts[ctx].g_mode == mr.ctx.g_mode
          && (!mr.ctx.virt || contexts[ctx].vmid == mr.ctx.vmid)) begin
        r.ctx = ctx;
      end
    end
    x              = contexts[r.ctx];
    r.va           = {mr.vpn, 12'h000};
    r.access       = mr.access;
    r.priv_u       = mr.priv_u;
    r.hlvx         = mr.hlvx;
    r.sum          = mr.ctx.sum;
    r.mxr          = mr.ctx.mxr;
    r.g_mxr        = mr.ctx.g_mxr;
    r.adue         = mr.ctx.adue;
    r.g_adue       = mr.ctx.g_adue;

    answer_map     = -1;
    answer_dirtied = 1'b0;
    f              = '0;
    f.id           = FILL_ID_W'(mr.id);
    f.result       = RES_FAULT;
    f.fault.access = mr.access;
    f.fault.priv_u = mr.priv_u;
    f.fault.hlvx   = mr.hlvx;
    f.fault.kind   = FLT_PAGE;

    if (chance(retry_pct)) begin
      f.result = RES_RETRY;
      return f;
    end
    if (!va_canonical(r)) begin
      return f;
    end
    index = find_map(r);
    if (index < 0) begin
      return f;
    end
    m = maps[index];
    if (m.access_fault) begin
      f.fault.kind = FLT_ACCESS;
      return f;
    end
    if (m.implicit_fault) begin
      f.fault.kind     = FLT_GUEST;
      f.fault.implicit = 1'b1;
      f.fault.gpa      = PA_W'(m.implicit_gpa);
      return f;
    end

    // A walk faults on its own access; an L2 hit returns the entry unchecked
    vs_ok = m.vs_bare ||
        (vs_allowed(r, m.perm) && !(r.access == ACC_STORE && !m.perm.d && !r.adue));
    g_ok = !x.virt ||
        (g_allowed(r, m.gperm) && !(r.access == ACC_STORE && !m.gperm.d && !r.g_adue));
    if (!vs_ok && (mr.must_walk || chance(50) || force_fault)) begin
      f.fault.dep = 1'b1;
      return f;
    end
    if (vs_ok && !g_ok && (mr.must_walk || chance(50) || force_fault)) begin
      f.fault.dep  = 1'b1;
      f.fault.kind = FLT_GUEST;
      f.fault.gpa  = XLEN'(guest_addr(r, m) | longint'(rnd(4096)));
      return f;
    end
    if (vs_ok && g_ok && r.access == ACC_STORE && (mr.must_walk || chance(50))) begin
      if (!maps[index].perm.d || !maps[index].gperm.d) begin
        maps[index].clean_perm  = maps[index].perm;
        maps[index].clean_gperm = maps[index].gperm;
        maps[index].dirtied     = int'(now);
        answer_dirtied          = 1'b1;
      end
      maps[index].perm.d  = 1'b1;
      maps[index].gperm.d = 1'b1;
      m                   = maps[index];
    end

    answer_map      = index;
    f.result        = RES_LEAF;
    f.entry.vpn     = VPN_W'(mr.vpn);
    f.entry.size    = pt_pgsize_e'(m.size);
    f.entry.asid    = mr.ctx.asid;
    f.entry.vmid    = mr.ctx.virt ? mr.ctx.vmid : '0;
    f.entry.glb     = m.glb;
    f.entry.virt    = m.virt;
    f.entry.vs_bare = m.vs_bare;
    f.entry.ppn     = PPN_W'(m.ppn | (rnd64() & (pages_of(m.size) - 1)));
    f.entry.perm    = m.vs_bare ? '1 : m.perm;
    f.entry.gperm   = m.gperm;
    f.entry.frag    = m.frag;
    f.entry.gbig    = m.gbig;
    f.entry.ghash   = m.virt ? pt_ghash(FULL_VPN_W'(VPN_W'(guest_addr(r, m) >> 12))) : '0;
    return f;
  endfunction

  // Would the request that made this miss check clean against the entry, so
  // that the fill answers it at once? A plain miss whose context is gone may
  // have been given an entry of the live tables, so its page fault is walked.
  function automatic bit owner_answers(input pt_miss_req_t mr, input pt_fill_t f, input bit gone);
    bit vs_fail;
    bit walk;
    pt_perm_t p;
    pt_gperm_t g;
    if (f.result == RES_FAULT) begin
      return 1'b1;
    end
    p = f.entry.perm;
    g = f.entry.gperm;
    vs_fail = 1'b0;
    unique case (mr.access)
      ACC_FETCH: vs_fail = !p.x;
      ACC_LOAD:  vs_fail = mr.hlvx ? !p.x : !(p.r || (p.x && mr.ctx.mxr));
      default:   vs_fail = !p.w;
    endcase
    if (p.u && !mr.priv_u) begin
      vs_fail |= mr.access == ACC_FETCH || !mr.ctx.sum;
    end
    vs_fail |= !p.u && mr.priv_u;
    if (f.entry.vs_bare) begin
      vs_fail = 1'b0;
    end
    if (vs_fail) begin
      return !gone || mr.must_walk;
    end
    walk = mr.access == ACC_STORE && !p.d && !f.entry.vs_bare;
    if (f.entry.virt) begin
      unique case (mr.access)
        ACC_FETCH: walk |= !g.x;
        ACC_LOAD:  walk |= mr.hlvx ? !g.x : !(g.r || (g.x && mr.ctx.g_mxr));
        default:   walk |= !g.w || !g.d;
      endcase
    end
    return !walk;
  endfunction

  int unsigned hot_pages = 12;

  function automatic tb_req_t random_req(input int unsigned ctx);
    tb_req_t r;
    tb_ctx_t x;
    x        = contexts[ctx];
    r.ctx    = ctx;
    r.access = pt_access_e'(rnd(3));
    r.priv_u = chance(40);
    r.hlvx   = r.access == ACC_LOAD && chance(10);
    r.sum    = chance(50);
    r.mxr    = chance(30);
    r.g_mxr  = chance(30);
    r.adue   = chance(50);
    r.g_adue = chance(70);
    r.va     = rnd64();
    // mstatus.MXR also acts on the VS-stage
    if (x.virt) begin
      r.mxr |= r.g_mxr;
    end
    if (x.s_mode == MODE_BARE && (!x.virt || x.g_mode == MODE_BARE)) begin
      return r;
    end
    if (chance(4)) begin
      // Unmapped, and sometimes outside the translated width
      r.va = {36'h0, 16'(rnd(65536)), 12'h0} | 64'h0000_0020_0000_0000;
      if (chance(50) && x.s_mode != MODE_BARE) begin
        r.va[62] = 1'b1;
      end
      return r;
    end
    begin
      int unsigned pick;
      int unsigned count;
      int          found;
      count = 0;
      found = -1;
      pick  = chance(75) ? rnd(hot_pages) : rnd(64);
      for (int unsigned index = 0; index < map_count; index++) begin
        if (map_in_ctx(maps[index], ctx)) begin
          if (count == pick) begin
            found = int'(index);
          end
          count++;
        end
      end
      if (found < 0) begin
        found = -1;
        for (int unsigned index = 0; index < map_count && found < 0; index++) begin
          if (map_in_ctx(maps[index], ctx)) begin
            found = int'(index);
          end
        end
      end
      if (found >= 0) begin
        tb_map_t m;
        longint unsigned sub;
        m = maps[found];
        sub = m.size == 0 ? 0 : longint'(rnd(3)) * (pages_of(m.size) / 3);
        r.va = {52'(m.vpn + sub), 12'(rnd(4096))};
        // Sign extension of the upper half
        if (x.s_mode == MODE_SV39 && r.va[38]) begin
          r.va[63:39] = '1;
        end
        if (x.s_mode == MODE_SV48 && r.va[47]) begin
          r.va[63:48] = '1;
        end
        if (x.s_mode == MODE_SV57 && r.va[56]) begin
          r.va[63:57] = '1;
        end
        // A few aliases outside the translated width, equal in the tag bits
        if (chance(2)) begin
          int unsigned flip;
          flip       = 50 + rnd(13);
          r.va[flip] = !r.va[flip];
        end
      end
    end
    return r;
  endfunction

  function automatic bit entry_covered(input pt_tlb_entry_t e, input pt_action_t a);
    longint unsigned               size_pages;
    longint unsigned               entry_first;
    longint unsigned               entry_last;
    longint unsigned               range_first;
    longint unsigned               range_last;
    bit                            overlap;
    bit                            scope;
    bit              [GHASH_W-1:0] hash_first;
    bit              [GHASH_W-1:0] hash_last;
    size_pages  = pages_of(int'(e.size));
    entry_first = longint'(e.vpn) & ~(size_pages - 1);
    entry_last  = entry_first + size_pages - 1;
    range_first = 64'(a.vpn) & ((64'd1 << VPN_W) - 1);
    range_last  = range_first + longint'(a.pages) - 1;
    overlap     = entry_first <= range_last && range_first <= entry_last;
    // A range past the top of the tag goes on from page 0
    if (range_last >> VPN_W != 0) begin
      overlap |= entry_first <= (range_last & ((64'd1 << VPN_W) - 1));
    end
    scope       = a.scope_vs ? (e.virt && e.vmid == a.vmid) : !e.virt;
    hash_first  = pt_ghash(FULL_VPN_W'(VPN_W'(a.vpn)));
    hash_last   = pt_ghash(FULL_VPN_W'(VPN_W'(a.vpn + FULL_VPN_W'(a.pages) - 1)));
    unique case (a.kind)
      SD_ADDR: return scope && (e.frag || overlap) && (!a.use_asid || (!e.glb && e.asid == a.asid));
      SD_ASID: return scope && !e.glb && e.asid == a.asid;
      SD_GPA:
      return e.virt && (a.every || e.vmid == a.vmid)
                   && (e.gbig || e.ghash == hash_first || e.ghash == hash_last);
      SD_VMID: return e.virt && e.vmid == a.vmid;
      default: return a.every || scope;
    endcase
  endfunction

  // Table entries the action really covers, at their cached size
  function automatic bit map_covered(input tb_map_t m, input pt_action_t a);
    longint unsigned first;
    longint unsigned last;
    longint unsigned range_last;
    bit              scope;
    first      = m.vpn & ((64'd1 << VPN_W) - 1);
    last       = first + pages_of(m.size) - 1;
    range_last = (64'(a.vpn) & ((64'd1 << VPN_W) - 1)) + 64'(a.pages) - 1;
    scope      = a.scope_vs ? (m.virt && m.vmid == a.vmid) : !m.virt;
    unique case (a.kind)
      SD_ADDR:
      return scope && ((first <= range_last && (64'(a.vpn) & ((64'd1 << VPN_W) - 1)) <= last)
                       || (range_last >> VPN_W != 0
                           && first <= (range_last & ((64'd1 << VPN_W) - 1))))
                   && (!a.use_asid || (!m.glb && m.asid == a.asid));
      SD_ASID: return scope && !m.glb && m.asid == a.asid;
      SD_GPA: begin
        longint unsigned gfirst;
        longint unsigned glast;
        gfirst = m.gppn;
        glast  = m.gppn + pages_of(m.size) - 1;
        return m.virt && (a.every || m.vmid == a.vmid)
            && gfirst <= 64'(a.vpn) + 64'(a.pages) - 1 && 64'(a.vpn) <= glast;
      end
      SD_VMID: return m.virt && m.vmid == a.vmid;
      default: return a.every || scope;
    endcase
  endfunction

  function automatic pt_action_t random_action();
    pt_action_t a;
    tb_map_t    m;
    m = maps[rnd(map_count)];
    a = '0;
    a.kind = pt_sd_kind_e'(rnd(5));
    a.scope_vs = m.virt;
    a.use_asid = chance(50);
    a.every = chance(20);
    a.asid = m.asid;
    a.vmid = m.vmid;
    a.pages = 10'(chance(50) ? 1 : 1 + rnd(MAX_PAGES));
    a.vpn = 52'(m.vpn + longint'(rnd(int'(pages_of(m.size > 1 ? 1 : m.size)))) - longint'(rnd(2)));
    if (a.kind == SD_GPA) begin
      a.vpn =
          52'(m.gppn >= 300 ? m.gppn + longint'(rnd(600)) - 64'd300 : m.gppn + longint'(rnd(300)));
    end
    return a;
  endfunction

  // The NATIVE build receives guest actions rewritten as ALL, as decoded
  function automatic pt_action_t as_decoded(input pt_action_t a);
    pt_action_t d;
    d = a;
    if (!HYP && (a.kind == SD_GPA || a.kind == SD_VMID || a.scope_vs)) begin
      d       = '0;
      d.kind  = SD_ALL;
      d.every = 1'b1;
    end
    return d;
  endfunction

endpackage
