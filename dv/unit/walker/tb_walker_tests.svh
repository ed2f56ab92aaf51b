// =============================================================================
// tb_walker_tests.svh : directed and random tests of tb_walker
// =============================================================================

// ===========================================================================
// Contexts and mappings
// ===========================================================================
function automatic pt_wctx_t single_ctx(input pt_mode_e mode, input logic [ASID_W-1:0] asid);
  return make_ctx(1'b0, mode, asid, alloc_host(1, 1), MODE_BARE, '0, '0);
endfunction

function automatic pt_wctx_t two_stage_ctx(input pt_mode_e s_mode, input pt_mode_e g_mode,
                                           input logic [ASID_W-1:0] asid, input int unsigned vmid);
  logic [PPN_W-1:0] g_root;
  logic [PPN_W-1:0] s_root;
  // The NATIVE build walks these as single-stage contexts, each with its
  // own ASID because the tables differ
  if (!HYP) begin
    return single_ctx(s_mode == MODE_BARE ? MODE_SV39 : s_mode, asid ^ ASID_W'(vmid << 8));
  end
  g_root = g_mode == MODE_BARE ? '0 : alloc_host(4, 4);
  s_root = s_mode == MODE_BARE ? '0 : alloc_guest(g_root, g_mode);
  return make_ctx(1'b1, s_mode, asid, s_root, g_mode, VMID_W'(vmid), g_root);
endfunction

function automatic logic [PPN_W-1:0] random_ppn(input int level);
  logic [PPN_W-1:0] ppn;
  ppn = {$urandom, $urandom};
  ppn[PPN_W-1] = 1'b0;
  return ppn & ~((PPN_W'(1) << (9 * level)) - 1);
endfunction

function automatic logic [63:0] random_flags(input bit guest_stage);
  logic [63:0] f;
  f = V;
  if ($urandom_range(99) < 4) f = '0;
  if ($urandom_range(99) < 75) f |= R;
  if ($urandom_range(99) < 50) f |= W;
  if ($urandom_range(99) < 40) f |= X;
  if (!(f & (R | X))) f |= R;
  if ($urandom_range(99) < 5) f = (f & ~R) | W;
  if ($urandom_range(99) < (guest_stage ? 92 : 40)) f |= U;
  if ($urandom_range(99) < 15) f |= G;
  if ($urandom_range(99) < 70) f |= A;
  if ($urandom_range(99) < 50) f |= D;
  if ($urandom_range(99) < 3) f |= 64'h1 << $urandom_range(63, 54);
  return f;
endfunction

function automatic pt_access_e random_access();
  int unsigned r;
  r = $urandom_range(2);
  return r == 0 ? ACC_FETCH : r == 1 ? ACC_LOAD : ACC_STORE;
endfunction

function automatic void random_ctx_bits(inout pt_wctx_t c);
  c.sum    = $urandom_range(1);
  c.mxr    = $urandom_range(1);
  c.g_mxr  = $urandom_range(1);
  c.adue   = $urandom_range(99) < 60;
  c.g_adue = $urandom_range(99) < 60;
endfunction

function automatic logic [63:0] canonical(input logic [63:0] va, input pt_mode_e mode);
  int top_bit;
  top_bit = 12 + 9 * top_of(mode) + 8;
  return va[top_bit] ? va | ~((64'h1 << top_bit) - 1) : va & ((64'h1 << top_bit) - 1);
endfunction

// Map a guest page: VS leaf at vs_level, G leaf at g_level. Returns the GPA
// of the page of va.
function automatic addr_t map_guest(input pt_wctx_t c, input logic [63:0] va, input int vs_level,
                                    input logic [63:0] vs_flags, input int g_level,
                                    input logic [63:0] g_flags);
  addr_t region;
  addr_t gpa;
  addr_t leaf_gpa;
  region          = guest_data_next;
  guest_data_next = guest_data_next + 56'h4000_0000;
  if (c.s_mode == MODE_BARE) begin
    gpa = addr_t'({va[63:12], 12'h000});
  end else begin
    leaf_gpa = region & ~((addr_t'(1) << (12 + 9 * vs_level)) - 1);
    gpa = leaf_gpa | (addr_t'(va) & ((addr_t'(1) << (12 + 9 * vs_level)) - 1) & ~addr_t'(12'hfff));
    map_s(c.s_root, c.s_mode, 1'b1, c.g_root, c.g_mode, va, PPN_W'(leaf_gpa >> 12), vs_level,
          vs_flags, '0);
  end
  if (c.g_mode != MODE_BARE) begin
    map_g(c.g_root, c.g_mode, gpa, random_ppn(g_level), g_level, g_flags);
  end
  return gpa;
endfunction

// ===========================================================================
// Walk-cache views
// ===========================================================================
function automatic int unsigned vs_entries(input int virt, input int vmid, input int asid);
  int unsigned n;
  n = 0;
  for (int i = 0; i < PWC_VS; i++) begin
    if (dut.u_pwc.u_vs.valid_q[i]
          && (virt < 0 || dut.u_pwc.u_vs.entry_q[i].virt == 1'(virt))
          && (vmid < 0 || dut.u_pwc.u_vs.entry_q[i].vmid == VMID_W'(vmid))
          && (asid < 0 || dut.u_pwc.u_vs.entry_q[i].asid == ASID_W'(asid))) begin
      n++;
    end
  end
  return n;
endfunction

`ifndef PT_NATIVE
function automatic int unsigned g_entries(input int vmid);
  int unsigned n;
  n = 0;
  for (int i = 0; i < PWC_G; i++) begin
    if (dut.u_pwc.g_hyp.u_g.valid_q[i]
          && (vmid < 0 || dut.u_pwc.g_hyp.u_g.entry_q[i].vmid == VMID_W'(vmid))) begin
      n++;
    end
  end
  return n;
endfunction

function automatic int unsigned nest_entries(input int vmid);
  int unsigned n;
  n = 0;
  for (int i = 0; i < PWC_NEST; i++) begin
    if (dut.u_pwc.g_hyp.u_nest.valid_q[i]
          && (vmid < 0 || dut.u_pwc.g_hyp.u_nest.entry_q[i].vmid == VMID_W'(vmid))) begin
      n++;
    end
  end
  return n;
endfunction
`else
function automatic int unsigned g_entries(input int vmid);
  return 0;
endfunction

function automatic int unsigned nest_entries(input int vmid);
  return 0;
endfunction
`endif

// ===========================================================================
// Purge requests
// ===========================================================================
function automatic pt_action_t action(input pt_sd_kind_e kind, input logic scope_vs,
                                      input logic every, input int asid, input int vmid);
  pt_action_t a;
  a          = '0;
  a.kind     = kind;
  a.scope_vs = scope_vs;
  a.every    = every;
  a.use_asid = kind == SD_ASID;
  a.asid     = ASID_W'(asid);
  a.vmid     = VMID_W'(vmid);
  a.pages    = 10'd1;
  return a;
endfunction

task automatic send_purge(input logic [DSEQ_W-1:0] dseq, input pt_action_t acts[$],
                          input logic [NUM_HARTS-1:0] targets);
  foreach (acts[i]) begin
    pt_sd_disp_t d;
    d        = '0;
    d.dseq   = dseq;
    d.slot   = SLOT_W'(dseq);
    d.action = acts[i];
    d.first  = i == 0;
    d.last   = i == acts.size() - 1;
    purge_q.push_back(d);
    purge_tq.push_back(targets);
  end
endtask

task automatic wait_done(input logic [DSEQ_W-1:0] dseq, input int limit);
  int n;
  n = 0;
  while (done_dseq != dseq && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (done_dseq != dseq) begin
    fail($sformatf("purge done stays %0d, expected %0d within %0d cycles", done_dseq, dseq, limit));
  end
endtask

// ===========================================================================
// Tests
// ===========================================================================
task automatic test_sizes();
  int unsigned mark;
  pt_wctx_t    c39;
  pt_wctx_t    c48;
  pt_fill_t    got;
  logic [63:0] va;
  begin_test("page sizes, Sv39 and Sv48", mark);
  c39 = single_ctx(MODE_SV39, 16'h11);
  c48 = single_ctx(MODE_SV48, 16'h12);
  for (int level = 0; level < 3; level++) begin
    va = 64'h4000_0000 * (level + 1) + (64'h1000 << (9 * level));
    map_s(c39.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(level), level,
          V | R | W | X | A | D, '0);
    walk_one(level, make_req(c39, va, ACC_LOAD, 1'b0, 3'(level)), got);
    expect_leaf($sformatf("Sv39 level %0d", level), got, pt_pgsize_e'(level));
  end
  for (int level = 0; level < 4; level++) begin
    va = level == 3 ? 64'h0000_0180_0000_0000 : 64'h4000_0000 * (level + 1) + 64'h20_0000;
    map_s(c48.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(level), level,
          V | R | X | U | A | D, '0);
    walk_one(level + 4, make_req(c48, va, ACC_FETCH, 1'b1, 3'(level)), got);
    expect_leaf($sformatf("Sv48 level %0d", level), got, pt_pgsize_e'(level));
  end
  // Sv57 up to the 256 TiB leaf
  begin
    pt_wctx_t c57;
    c57 = single_ctx(MODE_SV57, 16'h13);
    for (int level = 0; level < 5; level++) begin
      va = 64'h0001_0000_0000_0000 * (level + 1) + 64'h4000_0000 * level;
      map_s(c57.s_root, MODE_SV57, 1'b0, '0, MODE_BARE, va, random_ppn(level), level,
            V | R | W | A | D, '0);
      walk_one(level, make_req(c57, va, ACC_STORE, 1'b0, 3'(level)), got);
      expect_leaf($sformatf("Sv57 level %0d", level), got, pt_pgsize_e'(level));
    end
  end

  // Upper half of the address space
  va = canonical(64'hffff_ffff_c000_3000, MODE_SV39);
  map_s(c39.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A | G, '0);
  walk_one(9, make_req(c39, va, ACC_LOAD, 1'b0, 3'd1), got);
  expect_leaf("Sv39 upper half", got, PG_4K);
  if (got.entry.glb != 1'b1) fail("global leaf not marked");
  end_test("page sizes, Sv39 and Sv48", mark);
endtask

task automatic test_single_faults();
  int unsigned mark;
  pt_wctx_t    c;
  pt_fill_t    got;
  logic [63:0] va;
  begin_test("single-stage faults", mark);
  c  = single_ctx(MODE_SV39, 16'h21);

  // Access-independent page faults
  va = 64'h1000_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, R | A, '0);
  walk_one(0, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_fault("V clear", got, FLT_PAGE, 0, 0);

  va = 64'h1000_1000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | W | A | D, '0);
  walk_one(0, make_req(c, va, ACC_STORE, 1'b0, 0), got);
  expect_fault("W without R", got, FLT_PAGE, 0, 0);

  for (int b = 54; b < 64; b += 3) begin
    va = 64'h1000_2000 + 64'h1000 * b;
    map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A | (64'h1 << b),
          '0);
    walk_one(1, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
    expect_fault($sformatf("reserved bit %0d", b), got, FLT_PAGE, 0, 0);
  end

  va = 64'h2000_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, A);
  walk_one(2, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_fault("non-leaf with A", got, FLT_PAGE, 0, 0);

  va = 64'h3000_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V, '0);
  walk_one(2, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_fault("pointer at level 0", got, FLT_PAGE, 0, 0);

  va = 64'h4020_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(1) | 44'h1, 1, V | R | A, '0);
  walk_one(3, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_fault("misaligned superpage", got, FLT_PAGE, 0, 0);

  walk_one(3, make_req(c, 64'h0000_0040_0000_0000, ACC_LOAD, 1'b0, 0), got);
  expect_fault("non-canonical address", got, FLT_PAGE, 0, 0);

  // Access-dependent page faults
  va = 64'h5000_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | U | A, '0);
  walk_one(4, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_fault("S load of U page without SUM", got, FLT_PAGE, 1, 0);
  c.sum = 1'b1;
  walk_one(4, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_leaf("S load of U page with SUM", got, PG_4K);
  c.sum = 1'b0;

  va = 64'h5000_1000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | X | U | A, '0);
  c.sum = 1'b1;
  walk_one(4, make_req(c, va, ACC_FETCH, 1'b0, 0), got);
  expect_fault("S fetch of U page", got, FLT_PAGE, 1, 0);
  c.sum = 1'b0;

  va = 64'h5000_2000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  walk_one(5, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("U load of S page", got, FLT_PAGE, 1, 0);

  va = 64'h5000_3000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | X | A, '0);
  walk_one(5, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_fault("load of execute-only page", got, FLT_PAGE, 1, 0);
  c.mxr = 1'b1;
  walk_one(5, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_leaf("load of execute-only page with MXR", got, PG_4K);
  c.mxr = 1'b0;

  va = 64'h5000_4000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  walk_one(6, make_req(c, va, ACC_STORE, 1'b0, 0), got);
  expect_fault("store to read-only page", got, FLT_PAGE, 1, 0);
  walk_one(6, make_req(c, va, ACC_FETCH, 1'b0, 0), got);
  expect_fault("fetch from non-executable page", got, FLT_PAGE, 1, 0);

  // Access fault
  va = 64'h6000_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  err_word[word(find_s(c.s_root, MODE_SV39, 1'b0, MODE_BARE, va, 0))] = 1;
  walk_one(7, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_fault("error on the leaf read", got, FLT_ACCESS, 0, 0);
  va = 64'h6020_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  err_word[word(find_s(c.s_root, MODE_SV39, 1'b0, MODE_BARE, va, 1))] = 1;
  walk_one(7, make_req(c, va, ACC_STORE, 1'b0, 0), got);
  expect_fault("error on a pointer read", got, FLT_ACCESS, 0, 0);
  va = 64'h8040_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | X | A, '0);
  err_word[word(find_s(c.s_root, MODE_SV39, 1'b0, MODE_BARE, va, 2))] = 1;
  walk_one(7, make_req(c, va, ACC_FETCH, 1'b0, 0), got);
  expect_fault("error on the root read of a fetch", got, FLT_ACCESS, 0, 0);
  end_test("single-stage faults", mark);
endtask

task automatic test_ad_update();
  int unsigned        mark;
  pt_wctx_t           c;
  pt_fill_t           got;
  logic        [63:0] va;
  addr_t              leaf;
  int unsigned        prior;
  begin_test("A/D update and restart", mark);
  c  = single_ctx(MODE_SV48, 16'h31);

  va = 64'h7000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | W, '0);
  walk_one(0, make_req(c, va, ACC_STORE, 1'b0, 0), got);
  expect_fault("store, A clear, ADUE clear", got, FLT_PAGE, 1, 0);

  c.adue = 1'b1;
  leaf   = find_s(c.s_root, MODE_SV48, 1'b0, MODE_BARE, va, 0);
  prior  = atomics;
  walk_one(0, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  expect_leaf("load sets A", got, PG_4K);
  if ((rd(leaf) & (A | D)) != A) fail($sformatf("after load PTE %h", rd(leaf)));
  if (got.entry.perm.d) fail("load of a clean page reports D");
  walk_one(0, make_req(c, va, ACC_STORE, 1'b0, 0), got);
  expect_leaf("store sets D", got, PG_4K);
  if ((rd(leaf) & (A | D)) != (A | D)) fail($sformatf("after store PTE %h", rd(leaf)));
  if (atomics - prior != 2) fail($sformatf("%0d AtomicCompares, expected 2", atomics - prior));

  // The PTE changes between the read and the update
  va = 64'h7000_1000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | W, '0);
  leaf = find_s(c.s_root, MODE_SV48, 1'b0, MODE_BARE, va, 0);
  race_word[word(leaf)] = 1;
  prior = atomics;
  walk_one(1, make_req(c, va, ACC_STORE, 1'b0, 0), got);
  expect_leaf("compare failure restarts", got, PG_4K);
  if (atomics - prior != 2)
    fail($sformatf("%0d AtomicCompares after a race, expected 2", atomics - prior));
  if ((rd(leaf) & (A | D | 64'h100)) != (A | D | 64'h100))
    fail($sformatf("after race PTE %h", rd(leaf)));

  // Error answer to the AtomicCompare
  va = 64'h7000_2000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | W | A, '0);
  leaf = find_s(c.s_root, MODE_SV48, 1'b0, MODE_BARE, va, 0);
  walk_one(2, make_req(c, va, ACC_STORE, 1'b0, 0), got);
  expect_leaf("store on A page", got, PG_4K);
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000, random_ppn(0), 0, V | R | W | A,
        '0);
  leaf = find_s(c.s_root, MODE_SV48, 1'b0, MODE_BARE, va + 64'h1000, 0);
  check_ref = 1'b0;
  race_word[word(leaf)] = 1;
  err_word[word(leaf)] = 1;
  walk_one(2, make_req(c, va + 64'h1000, ACC_STORE, 1'b0, 0), got);
  check_ref = 1'b1;
  expect_fault("error on the leaf read prior the update", got, FLT_ACCESS, 0, 0);
  end_test("A/D update and restart", mark);
endtask

task automatic test_two_stage_faults();
  int unsigned        mark;
  pt_wctx_t           c;
  pt_wctx_t           c39;
  pt_fill_t           got;
  logic        [63:0] va;
  addr_t              gpa;
  addr_t              table_gpa;
  int unsigned        prior;
  begin_test("two-stage faults, guest addresses, implicit flag", mark);
  c   = two_stage_ctx(MODE_SV48, MODE_SV48, 16'h41, 14'h5);
  c39 = two_stage_ctx(MODE_SV39, MODE_SV39, 16'h42, 14'h6);

  // Leaf of every size, both stages
  for (int vl = 0; vl < 3; vl++) begin
    for (int gl = 0; gl < 3; gl++) begin
      va = 64'h4000_0000 * (1 + vl * 3 + gl) + 64'h3000;
      void'(map_guest(c, va, vl, V | R | W | X | U | A | D, gl, V | R | W | X | U | A | D));
      walk_one(vl * 3 + gl, make_req(c, va, ACC_LOAD, 1'b1, 3'(gl)), got);
      expect_leaf($sformatf("VS level %0d over G level %0d", vl, gl), got,
                  pt_pgsize_e'(vl < gl ? vl : gl));
    end
  end

  // G-stage faults of the data page: 20, 21, 23. They follow the VS leaf
  // check of this access, so they are access dependent.
  va  = 64'h10_0000_0000;
  gpa = map_guest(c, va, 0, V | R | W | X | U | A | D, 0, V | R | U | A | D);
  walk_one(0, make_req(c, va, ACC_STORE, 1'b1, 0), got);
  expect_fault("guest store to read-only G page", got, FLT_GUEST, 1, 0);
  if (got.fault.gpa != gpa) fail($sformatf("gpa %h, expected %h", got.fault.gpa, gpa));
  walk_one(0, make_req(c, va, ACC_FETCH, 1'b1, 0), got);
  expect_fault("guest fetch from non-executable G page", got, FLT_GUEST, 1, 0);
  va  = 64'h10_4000_0000;
  gpa = map_guest(c, va, 0, V | R | W | X | U | A | D, 0, V | R | W | X | A | D);
  walk_one(1, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("G leaf without U", got, FLT_GUEST, 1, 0);
  va  = 64'h10_8000_0000;
  gpa = map_guest(c, va, 0, V | R | W | X | U | A | D, 0, '0);
  walk_one(1, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("G leaf invalid", got, FLT_GUEST, 1, 0);
  if (got.fault.gpa != gpa) fail($sformatf("gpa %h, expected %h", got.fault.gpa, gpa));

  // VS-stage faults: 12, 13, 15
  va = 64'h10_c000_0000;
  void'(map_guest(c, va, 0, V | R | A, 0, V | R | W | X | U | A | D));
  walk_one(2, make_req(c, va, ACC_STORE, 1'b0, 0), got);
  expect_fault("VS store to read-only page", got, FLT_PAGE, 1, 0);
  walk_one(2, make_req(c, va, ACC_FETCH, 1'b0, 0), got);
  expect_fault("VS fetch from non-executable page", got, FLT_PAGE, 1, 0);

  // HLVX needs X in both stages
  va = 64'h11_0000_0000;
  void'(map_guest(c, va, 0, V | R | A, 0, V | R | W | X | U | A | D));
  begin
    pt_walk_req_t r;
    r      = make_req(c, va, ACC_LOAD, 1'b1, 0);
    r.hlvx = 1'b1;
    walk_one(2, r, got);
    expect_fault("HLVX of a page without X", got, FLT_PAGE, 1, 0);
    if (!got.fault.hlvx) fail("fault lost the HLVX flag");
  end

  // Implicit fault: the G-stage does not map a VS table page
  va        = 64'h20_0000_0000;
  gpa       = map_guest(c, va, 0, V | R | U | A, 0, V | R | W | X | U | A | D);
  table_gpa = addr_t'(rd(find_s(c.s_root, MODE_SV48, 1'b1, c.g_mode, va, 1)) >> 10) << 12;
  map_g(c.g_root, c.g_mode, table_gpa, '0, 0, '0);
  walk_one(3, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("VS table page unmapped in G", got, FLT_GUEST, 0, 1);
  if (got.fault.gpa != table_gpa + addr_t'(((va >> 12) & 64'h1ff) * 8)) begin
    fail($sformatf("implicit gpa %h, table %h", got.fault.gpa, table_gpa));
  end

  // GPA wider than the x4 root
  va = 64'h4000_0000;
  map_s(c39.s_root, MODE_SV39, 1'b1, c39.g_root, c39.g_mode, va, 44'h2000_0000, 0, V | R | A, '0);
  walk_one(4, make_req(c39, va, ACC_LOAD, 1'b0, 0), got);
  expect_fault("GPA above 41 bits", got, FLT_GUEST, 1, 0);
  if (got.fault.gpa != 56'h200_0000_0000) fail($sformatf("gpa %h", got.fault.gpa));

  // GPA above the G-stage width: the fault keeps every bit of it
  va = 64'h25_0000_0000;
  map_s(c.s_root, MODE_SV48, 1'b1, c.g_root, c.g_mode, va, 44'h834_5678_9abc, 0, V | R | U | A, '0);
  walk_one(4, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("GPA above 50 bits", got, FLT_GUEST, 1, 0);
  if (got.fault.gpa != 56'h83_4567_89ab_c000) fail($sformatf("gpa %h", got.fault.gpa));

  // Access fault on a G-stage PTE
  va  = 64'h21_0000_0000;
  gpa = map_guest(c, va, 0, V | R | U | A, 0, V | R | U | A);
  begin
    addr_t        slot_pa;
    logic  [63:0] e;
    slot_pa = addr_t'(c.g_root) << 12;
    for (int i = 3; i > 0; i--) begin
      e       = rd(slot_pa + addr_t'(((gpa >> (12 + 9 * i)) & (i == 3 ? 56'h7ff : 56'h1ff)) * 8));
      slot_pa = addr_t'(e[53:10]) << 12;
    end
    err_word[word(slot_pa+addr_t'(((gpa>>12)&56'h1ff)*8))] = 1;
  end
  walk_one(5, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("error on the G leaf read", got, FLT_ACCESS, 1, 0);

  // VS A/D update: a guest write that sets the G-stage D bit of the table page
  c.adue    = 1'b1;
  c.g_adue  = 1'b1;
  va        = 64'h22_0000_0000;
  gpa       = map_guest(c, va, 0, V | R | W | U, 0, V | R | W | U | A | D);
  table_gpa = addr_t'(rd(find_s(c.s_root, MODE_SV48, 1'b1, c.g_mode, va, 1)) >> 10) << 12;
  map_g(c.g_root, c.g_mode, table_gpa, PPN_W'((table_gpa + GUEST_TABLE_OFS) >> 12), 0,
        V | R | W | U | A);
  prior = atomics;
  walk_one(6, make_req(c, va, ACC_STORE, 1'b1, 0), got);
  expect_leaf("VS A/D through the G-stage", got, PG_4K);
  if ((rd(find_s(c.s_root, MODE_SV48, 1'b1, c.g_mode, va, 0)) & (A | D)) != (A | D)) begin
    fail("VS leaf A/D not set");
  end
  if (atomics - prior != 2) fail($sformatf("%0d AtomicCompares, expected 2", atomics - prior));

  // The same update with the table page read-only in the G-stage
  va        = 64'h23_0000_0000;
  gpa       = map_guest(c, va, 0, V | R | W | U, 0, V | R | W | U | A | D);
  table_gpa = addr_t'(rd(find_s(c.s_root, MODE_SV48, 1'b1, c.g_mode, va, 1)) >> 10) << 12;
  map_g(c.g_root, c.g_mode, table_gpa, PPN_W'((table_gpa + GUEST_TABLE_OFS) >> 12), 0,
        V | R | U | A | D);
  walk_one(7, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("VS A update to a read-only table page", got, FLT_GUEST, 1, 1);

  // G-stage A/D clear without G ADUE
  c.g_adue = 1'b0;
  va       = 64'h24_0000_0000;
  void'(map_guest(c, va, 0, V | R | W | U | A | D, 0, V | R | W | U));
  walk_one(8, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("G leaf A clear", got, FLT_GUEST, 1, 0);

  // Bare stages
  begin
    pt_wctx_t cb;
    cb = two_stage_ctx(MODE_BARE, MODE_SV48, 16'h43, 14'h7);
    va = 64'h99_0000_0000;
    void'(map_guest(cb, va, 0, '0, 1, V | R | W | U | A | D));
    walk_one(9, make_req(cb, va, ACC_LOAD, 1'b1, 0), got);
    expect_leaf("VS Bare", got, PG_2M);
    if (!got.entry.glb) fail("VS Bare leaf not global");
    if (!got.entry.vs_bare || got.entry.perm != '1) fail("VS Bare leaf with VS permissions");
    walk_one(9, make_req(cb, va, ACC_LOAD, 1'b0, 0), got);
    expect_leaf("VS Bare, supervisor load", got, PG_2M);
    if (!got.entry.vs_bare || got.entry.perm != '1) fail("VS Bare leaf with VS permissions");
    walk_one(9, make_req(c, 64'h4000_3000, ACC_LOAD, 1'b1, 0), got);
    if (got.entry.vs_bare) fail("paged VS leaf marked Bare");
    cb = two_stage_ctx(MODE_SV39, MODE_BARE, 16'h44, 14'h8);
    va = 64'h4000_0000;
    map_s(cb.s_root, MODE_SV39, 1'b1, '0, MODE_BARE, va, random_ppn(1), 1, V | R | A | D | U, '0);
    walk_one(9, make_req(cb, va, ACC_LOAD, 1'b1, 0), got);
    expect_leaf("G Bare", got, PG_2M);
    if (!got.entry.gbig) fail("G Bare leaf without gbig");
  end
  end_test("two-stage faults, guest addresses, implicit flag", mark);
endtask

task automatic test_in_flight();
  int unsigned mark;
  pt_wctx_t    c;
  begin_test("eight walks in flight", mark);
  c             = single_ctx(MODE_SV48, 16'h51);
  lat_min       = 100;
  lat_max       = 140;
  max_in_flight = 0;
  for (int h = 0; h < NUM_HARTS; h++) begin
    logic [63:0] va;
    va = 64'h4000_0000 * (h + 1);
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[h].push_back(make_req(c, va, ACC_LOAD, 1'b0, 3'(h)));
  end
  wait_idle();
  if (max_in_flight != WALK_SLOTS) begin
    fail($sformatf("%0d memory requests in flight at most, expected %0d", max_in_flight, WALK_SLOTS
         ));
  end
  lat_min = 5;
  lat_max = 60;
  end_test("eight walks in flight", mark);
endtask

task automatic test_budget();
  int unsigned        mark;
  pt_wctx_t           c;
  pt_fill_t           got;
  logic        [63:0] va;
  addr_t              gpa;
  int unsigned        prior;
  longint             bus_latency;
  begin_test("warm two-stage walk within 96 cycles", mark);
  lat_min       = 40;
  lat_max       = 40;
  mem_ready_pct = 100;
  rsp_take_pct = 100;
  c             = two_stage_ctx(MODE_SV48, MODE_SV48, 16'h61, 14'h9);
  va            = 64'h12_3456_7000;
  gpa           = map_guest(c, va, 0, V | R | W | U | A | D, 0, V | R | W | U | A | D);
  map_s(c.s_root, MODE_SV48, 1'b1, c.g_root, c.g_mode, va + 64'h1000, PPN_W'((gpa >> 12) + 1), 0,
        V | R | W | U | A | D, '0);
  map_g(c.g_root, c.g_mode, gpa + 56'h1000, random_ppn(0), 0, V | R | W | U | A | D);
  walk_one(0, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("cold walk", got, PG_4K);
  $display("[%0d] cold two-stage walk: %0d cycles, %0d reads", cycle, last_latency, reads);
  prior = reads;
  walk_one(0, make_req(c, va + 64'h1000, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("warm walk", got, PG_4K);
  $display("[%0d] warm two-stage walk: %0d cycles, %0d PTE reads", cycle, last_latency,
           reads - prior);
  if (reads - prior != 2) fail($sformatf("warm walk read %0d PTEs, expected 2", reads - prior));
  if (last_latency > BUDGET)
    fail($sformatf("warm walk took %0d cycles, budget %0d", last_latency, BUDGET));

  // The same walks through the AXI manager, 40 cycles from AR to R
  walk_bus(make_req(c, va, ACC_LOAD, 1'b1, 0), got, bus_latency);
  expect_leaf("cold walk behind the AXI manager", got, PG_4K);
  walk_bus(make_req(c, va + 64'h1000, ACC_LOAD, 1'b1, 0), got, bus_latency);
  expect_leaf("warm walk behind the AXI manager", got, PG_4K);
  $display("[%0d] warm two-stage walk behind the AXI manager: %0d cycles", cycle, bus_latency);
  if (bus_latency > BUDGET)
    fail($sformatf("warm walk behind the AXI manager took %0d cycles, budget %0d", bus_latency,
                   BUDGET));

  // Sv57 over Sv57x4 reads two PTEs once warm, as every other pair
  c   = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h63, 14'ha);
  va  = 64'h00d2_3456_789a_b000;
  gpa = map_guest(c, va, 0, V | R | W | U | A | D, 0, V | R | W | U | A | D);
  map_s(c.s_root, MODE_SV57, 1'b1, c.g_root, c.g_mode, va + 64'h1000, PPN_W'((gpa >> 12) + 1), 0,
        V | R | W | U | A | D, '0);
  map_g(c.g_root, c.g_mode, gpa + 56'h1000, random_ppn(0), 0, V | R | W | U | A | D);
  walk_one(3, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("cold Sv57 over Sv57x4 walk", got, PG_4K);
  prior = reads;
  walk_one(3, make_req(c, va + 64'h1000, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("warm Sv57 over Sv57x4 walk", got, PG_4K);
  $display("[%0d] warm Sv57 over Sv57x4 walk: %0d cycles, %0d PTE reads", cycle, last_latency,
           reads - prior);
  if (reads - prior != 2) fail($sformatf("warm Sv57 walk read %0d PTEs, expected 2", reads - prior));
  if (last_latency > BUDGET)
    fail($sformatf("warm Sv57 walk took %0d cycles, budget %0d", last_latency, BUDGET));

  // Single stage, warm: one read
  c  = single_ctx(MODE_SV48, 16'h62);
  va = 64'h55_0000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000, random_ppn(0), 0, V | R | A, '0);
  walk_one(2, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
  prior = reads;
  walk_one(2, make_req(c, va + 64'h1000, ACC_LOAD, 1'b0, 0), got);
  $display("[%0d] warm single-stage walk: %0d cycles, %0d PTE reads", cycle, last_latency,
           reads - prior);
  if (reads - prior != 1) fail($sformatf("warm single-stage walk read %0d PTEs", reads - prior));
  lat_min       = 5;
  lat_max       = 60;
  mem_ready_pct = 80;
  rsp_take_pct = 80;
  end_test("warm two-stage walk within 96 cycles", mark);
endtask

task automatic test_partitions();
  int unsigned mark;
  pt_wctx_t    c5;
  pt_wctx_t    c6;
  begin_test("walk-cache partitions", mark);
  do_reset();
  part_cfg                   = '0;
  part_cfg.part[1].valid     = 1'b1;
  part_cfg.part[1].vmid      = 14'h5;
  part_cfg.part[1].vs_mask   = 32'h0000_000f;
  part_cfg.part[1].g_mask    = 32'h0000_000f;
  part_cfg.part[1].nest_mask = 16'h0003;
  part_cfg.vs_default        = 32'hffff_fff0;
  part_cfg.g_default         = 32'hffff_fff0;
  part_cfg.nest_default      = 16'hfffc;
  c5                         = two_stage_ctx(MODE_SV48, MODE_SV48, 16'h71, 14'h5);
  c6                         = two_stage_ctx(MODE_SV48, MODE_SV48, 16'h72, 14'h6);
  for (int k = 0; k < 24; k++) begin
    logic [63:0] va;
    va = 64'h80_0000_0000 * (k % 6) + 64'h4000_0000 * k;
    void'(map_guest(c5, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
    queue[k%NUM_HARTS].push_back(make_req(c5, va, ACC_LOAD, 1'b1, 0));
    void'(map_guest(c6, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
    queue[(k+3)%NUM_HARTS].push_back(make_req(c6, va, ACC_LOAD, 1'b1, 0));
  end
  wait_idle();
  for (int i = 0; i < PWC_VS; i++) begin
    if (dut.u_pwc.u_vs.valid_q[i] && (dut.u_pwc.u_vs.entry_q[i].vmid == 14'h5) != (i < 4)) begin
      fail($sformatf(
           "VS entry %0d of VMID %0d outside its partition", i, dut.u_pwc.u_vs.entry_q[i].vmid));
    end
  end
`ifndef PT_NATIVE
  for (int i = 0; i < PWC_G; i++) begin
    if (dut.u_pwc.g_hyp.u_g.valid_q[i] && (dut.u_pwc.g_hyp.u_g.entry_q[i].vmid == 14'h5) != (i < 4)) begin
      fail($sformatf("G entry %0d outside its partition", i));
    end
  end
  for (int i = 0; i < PWC_NEST; i++) begin
    if (dut.u_pwc.g_hyp.u_nest.valid_q[i] && (dut.u_pwc.g_hyp.u_nest.entry_q[i].vmid == 14'h5) != (i < 2)) begin
      fail($sformatf("nested entry %0d outside its partition", i));
    end
  end
`endif
  if (vs_entries(1, 5, -1) == 0 || g_entries(5) == 0 || nest_entries(5) == 0) begin
    fail("partitioned VMID holds no walk-cache entries");
  end

  // Reprogramming needs no flush: lookups still hit entries outside the new mask
  part_cfg.part[1].valid = 1'b0;
  begin
    pt_fill_t    got;
    int unsigned prior;
    logic [63:0] va;
    va = 64'h4000_0000 * 23 + 64'h80_0000_0000 * 5 + 64'h1000;
    void'(map_guest(c5, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
    prior = reads;
    walk_one(0, make_req(c5, va, ACC_LOAD, 1'b1, 0), got);
    expect_leaf("walk after reprogramming", got, PG_4K);
  end
  part_cfg              = '0;
  part_cfg.vs_default   = '1;
  part_cfg.g_default    = '1;
  part_cfg.nest_default = '1;
  end_test("walk-cache partitions", mark);
endtask

task automatic warm_caches(output pt_wctx_t s1, output pt_wctx_t s2, output pt_wctx_t v5,
                           output pt_wctx_t v6);
  s1 = single_ctx(MODE_SV48, 16'h1);
  s2 = single_ctx(MODE_SV48, 16'h2);
  v5 = two_stage_ctx(MODE_SV48, MODE_SV48, 16'h1, 14'h5);
  v6 = two_stage_ctx(MODE_SV48, MODE_SV48, 16'h1, 14'h6);
  for (int k = 0; k < 3; k++) begin
    logic [63:0] va;
    va = 64'h80_0000_0000 * k + 64'h4000_0000;
    map_s(s1.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A,
          k == 0 ? G : '0);
    if (k == 0) begin
      // Make the path of the first page global
      addr_t top_slot;
      top_slot = find_s(s1.s_root, MODE_SV48, 1'b0, MODE_BARE, va, 3);
      wr(top_slot, rd(top_slot) | G);
    end
    queue[0].push_back(make_req(s1, va, ACC_LOAD, 1'b0, 0));
    map_s(s2.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[1].push_back(make_req(s2, va, ACC_LOAD, 1'b0, 0));
    void'(map_guest(v5, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
    queue[2].push_back(make_req(v5, va, ACC_LOAD, 1'b1, 0));
    void'(map_guest(v6, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
    queue[3].push_back(make_req(v6, va, ACC_LOAD, 1'b1, 0));
  end
  wait_idle();
endtask

task automatic test_purge_caches();
  int unsigned mark;
  pt_wctx_t    s1;
  pt_wctx_t    s2;
  pt_wctx_t    v5;
  pt_wctx_t    v6;
  pt_action_t  acts[$];
  int unsigned n;
  logic [DSEQ_W-1:0] dseq;
  begin_test("purge of walk-cache entries per action kind", mark);
  do_reset();
  dseq = '0;
  warm_caches(s1, s2, v5, v6);

  // ADDR keeps every non-leaf entry
  n = vs_entries(-1, -1, -1) + g_entries(-1) + nest_entries(-1);
  acts = '{action(SD_ADDR, 1'b0, 1'b0, 1, 0)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (vs_entries(-1, -1, -1) + g_entries(-1) + nest_entries(-1) != n)
    fail("ADDR removed walk-cache entries");

  // ASID in scope S keeps the global path and other ASIDs
  acts = '{action(SD_ASID, 1'b0, 1'b0, 1, 0)};
  dseq++;
  send_purge(dseq, acts, 16'h1);
  wait_done(dseq, 40);
  for (int i = 0; i < PWC_VS; i++) begin
    if (dut.u_pwc.u_vs.valid_q[i] && !dut.u_pwc.u_vs.entry_q[i].virt
          && dut.u_pwc.u_vs.entry_q[i].asid == 16'h1 && !dut.u_pwc.u_vs.entry_q[i].glb) begin
      fail($sformatf("ASID 1 entry %0d survived", i));
    end
  end
  if (vs_entries(0, -1, 2) == 0) fail("ASID purge removed another ASID");
  begin
    int unsigned globals;
    globals = 0;
    for (int i = 0; i < PWC_VS; i++) begin
      globals += dut.u_pwc.u_vs.valid_q[i] && !dut.u_pwc.u_vs.entry_q[i].virt
            && dut.u_pwc.u_vs.entry_q[i].asid == 16'h1 && dut.u_pwc.u_vs.entry_q[i].glb;
    end
    if (globals == 0) fail("ASID purge removed the global path");
  end
  if (HYP && vs_entries(1, -1, 1) == 0) fail("scope S ASID purge removed V=1 entries");

  // GPA of VMID 6 removes its nested entries only
  n = vs_entries(1, 6, -1);
  acts = '{action(SD_GPA, 1'b1, 1'b0, 0, 6)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (HYP && (nest_entries(6) != 0 || nest_entries(5) == 0 || g_entries(6) == 0)) fail("GPA purge");
  if (vs_entries(1, 6, -1) != n) fail("GPA purge removed VS entries");

  // VMID 5 with two actions: every cache of the VMID
  acts = '{action(SD_ADDR, 1'b1, 1'b0, 0, 5), action(SD_VMID, 1'b1, 1'b0, 0, 5)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (vs_entries(1, 5, -1) != 0 || g_entries(5) != 0 || nest_entries(5) != 0)
    fail("VMID purge left entries");
  if (HYP && (vs_entries(1, 6, -1) == 0 || g_entries(6) == 0)) fail("VMID purge removed VMID 6");
  if (vs_entries(0, -1, -1) == 0) fail("VMID purge removed V=0 entries");

  // ALL in scope S, then everything
  acts = '{action(SD_ALL, 1'b0, 1'b0, 0, 0)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (vs_entries(0, -1, -1) != 0) fail("ALL scope S left V=0 entries");
  if (HYP && vs_entries(1, 6, -1) == 0) fail("ALL scope S removed V=1 entries");
  acts = '{action(SD_ALL, 1'b0, 1'b1, 0, 0)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (vs_entries(-1, -1, -1) + g_entries(-1) + nest_entries(-1) != 0)
    fail("ALL every left entries");
  end_test("purge of walk-cache entries per action kind", mark);
endtask

task automatic test_purge_walks();
  int unsigned mark;
  pt_wctx_t    c;
  pt_wctx_t    v;
  pt_action_t  acts  [$];
  int unsigned prior;
  longint      fired;
  begin_test("purge with walks in flight", mark);
  do_reset();
  c = single_ctx(MODE_SV48, 16'h81);
  v = two_stage_ctx(MODE_SV48, MODE_SV48, 16'h82, 14'ha);
  lat_min = 150;
  lat_max = 250;
  for (int h = 0; h < 8; h++) begin
    logic [63:0] va;
    va = 64'h4000_0000 * (h + 1);
    if (h % 2 == 0) begin
      map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
      queue[h].push_back(make_req(c, va, ACC_LOAD, 1'b0, 3'(h)));
    end else begin
      void'(map_guest(v, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
      queue[h].push_back(make_req(v, va, ACC_LOAD, 1'b1, 3'(h)));
    end
  end
  repeat (60) @(posedge clk);
  prior = retries;
  acts  = '{action(SD_ASID, 1'b0, 1'b0, 7, 0), action(SD_ALL, 1'b1, 1'b0, 0, 3)};
  send_purge(8'd1, acts, 16'h000f);
  fired = cycle;
  // The done number must not wait for the ended walks' reads
  wait_done(8'd1, 12);
  acts = '{action(SD_VMID, 1'b1, 1'b0, 0, 11)};
  send_purge(8'd2, acts, 16'h0000);
  acts = '{action(SD_ALL, 1'b0, 1'b1, 0, 0)};
  send_purge(8'd3, acts, 16'h0100);
  wait_done(8'd3, 20);
  wait_idle();
  if (retries - prior != 4)
    fail($sformatf("%0d walks answered RETRY, expected 4", retries - prior));
  // Walks that outlived the purge filled nothing
  if (vs_entries(-1, -1, -1) + g_entries(-1) + nest_entries(-1) != 0) begin
    fail("walks in flight at the purge filled the walk caches");
  end
  lat_min = 5;
  lat_max = 60;
  end_test("purge with walks in flight", mark);
endtask

task automatic test_purge_random();
  int unsigned mark;
  pt_wctx_t    c;
  logic [DSEQ_W-1:0] dseq;
  begin_test("random purges against random walks", mark);
  c    = single_ctx(MODE_SV39, 16'h91);
  dseq = done_dseq;
  for (int k = 0; k < 200; k++) begin
    logic [63:0] va;
    va = 64'h4000_0000 * (k % 250 + 1) + 64'h1000 * k;
    map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | W | A | D, '0);
    queue[$urandom_range(NUM_HARTS-1)].push_back(make_req(c, va, random_access(), 1'b0, 0));
    if ($urandom_range(9) == 0) begin
      pt_action_t  acts  [$];
      int unsigned count;
      count = $urandom_range(1, 4);
      acts  = {};
      for (int i = 0; i < count; i++) begin
        acts.push_back(action(
                       pt_sd_kind_e'($urandom_range(
                           4
                       )),
                       1'($urandom_range(
                           1
                       )),
                       1'($urandom_range(
                           1
                       )),
                       16'h91,
                       0
                       ));
      end
      dseq++;
      send_purge(dseq, acts, NUM_HARTS'({$urandom, $urandom}));
    end
    if ($urandom_range(3) == 0) begin
      @(posedge clk);
    end
  end
  wait_idle();
  if (done_dseq != dseq) fail($sformatf("purge done %0d, expected %0d", done_dseq, dseq));
  end_test("random purges against random walks", mark);
endtask

task automatic test_reset();
  int unsigned mark;
  pt_wctx_t    c;
  pt_fill_t    got;
  logic [63:0] va;
  begin_test("reset in mid-walk and a request in the first cycle", mark);
  c = single_ctx(MODE_SV48, 16'ha1);
  for (int h = 0; h < 8; h++) begin
    va = 64'h4000_0000 * (h + 1);
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[h].push_back(make_req(c, va, ACC_LOAD, 1'b0, 3'(h)));
  end
  repeat (70) @(posedge clk);
  rst_n = 1'b0;
  for (int h = 0; h < NUM_HARTS; h++) begin
    queue[h].delete();
  end
  va = 64'h4000_0000 * 3;
  queue[5].push_back(make_req(c, va, ACC_LOAD, 1'b0, 3'd2));
  repeat (3) @(posedge clk);
  #0.2 rst_n = 1'b1;
  prev_done       = '0;
  last_fired_dseq = '0;
  @(posedge clk);
  if (!(walk_valid[5] && walk_ready[5])) begin
    fail("request not taken in the first cycle after reset");
  end
  wait_idle();
  got = last_rsp[5];
  expect_leaf("walk after reset", got, PG_4K);
  if (done_dseq != '0) fail("purge done not zero after reset");
  end_test("reset in mid-walk and a request in the first cycle", mark);
endtask

task automatic test_random_single(input pt_mode_e mode, input int count);
  int unsigned mark;
  pt_wctx_t    c;
  string       name;
  name = $sformatf("random single-stage %s", mode.name());
  begin_test(name, mark);
  c = single_ctx(mode, ASID_W'($urandom));
  for (int k = 0; k < count; k++) begin
    logic         [63:0] va;
    pt_wctx_t            rc;
    pt_walk_req_t        r;
    int                  level;
    int unsigned         pick;
    level = $urandom_range(2);
    va = 64'h4000_0000 * (k % 250 + 1) + (64'($urandom) & 64'h3fff_f000);
    va    = va & ~((64'h1 << (12 + 9 * level)) - 1) | (64'($urandom) & ((64'h1 << (12 + 9 * level)) - 1) & ~64'hfff);
    pick = $urandom_range(99);
    if (pick < 4) begin
      va[40+$urandom_range(20)] ^= 1'b1;
    end else if (pick >= 8) begin
      logic [PPN_W-1:0] ppn;
      ppn = random_ppn(level);
      if (level != 0 && $urandom_range(99) < 5) ppn[0] = 1'b1;
      map_s(c.s_root, mode, 1'b0, '0, MODE_BARE, va, ppn, level, random_flags(1'b0), $urandom_range(
            99) < 3 ? A : ($urandom_range(99) < 10 ? G : '0));
      if ($urandom_range(99) < 3)
        err_word[word(find_s(c.s_root, mode, 1'b0, MODE_BARE, va, level))] = 1;
      if ($urandom_range(99) < 5)
        race_word[word(find_s(c.s_root, mode, 1'b0, MODE_BARE, va, level))] = 1;
    end
    rc = c;
    random_ctx_bits(rc);
    r = make_req(rc, va, random_access(), 1'($urandom_range(1)), MSHR_ID_W'(k));
    r.hlvx = r.access == ACC_LOAD && $urandom_range(9) == 0;
    queue[$urandom_range(NUM_HARTS-1)].push_back(r);
  end
  wait_idle(2_000_000);
  end_test(name, mark);
endtask

task automatic test_random_two_stage(input int count);
  int unsigned mark;
  pt_wctx_t    ctxs[11];
  begin_test("random two-stage", mark);
  ctxs[0] = two_stage_ctx(MODE_SV39, MODE_SV39, 16'hb1, 14'h11);
  ctxs[1] = two_stage_ctx(MODE_SV48, MODE_SV48, 16'hb2, 14'h12);
  ctxs[2] = two_stage_ctx(MODE_SV39, MODE_SV48, 16'hb3, 14'h13);
  ctxs[3] = two_stage_ctx(MODE_SV48, MODE_SV39, 16'hb4, 14'h14);
  ctxs[4] = two_stage_ctx(MODE_BARE, MODE_SV48, 16'hb5, 14'h15);
  ctxs[5] = two_stage_ctx(MODE_SV48, MODE_BARE, 16'hb6, 14'h16);
  ctxs[6] = two_stage_ctx(MODE_SV57, MODE_SV57, 16'hb7, 14'h17);
  ctxs[7] = two_stage_ctx(MODE_SV39, MODE_SV57, 16'hb8, 14'h18);
  ctxs[8] = two_stage_ctx(MODE_SV57, MODE_SV39, 16'hb9, 14'h19);
  ctxs[9] = two_stage_ctx(MODE_BARE, MODE_SV57, 16'hba, 14'h1a);
  ctxs[10] = two_stage_ctx(MODE_SV57, MODE_BARE, 16'hbb, 14'h1b);
  for (int k = 0; k < count; k++) begin
    logic         [63:0] va;
    pt_wctx_t            rc;
    pt_walk_req_t        r;
    int                  vs_level;
    int                  g_level;
    int unsigned         ci;
    ci       = $urandom_range(10);
    rc       = ctxs[ci];
    vs_level = $urandom_range(2);
    g_level  = $urandom_range(2);
    va       = 64'h4000_0000 * (k % 250 + 1) + (64'($urandom) & 64'h3fff_f000);
    if (rc.s_mode == MODE_BARE) begin
      va = guest_data_next + (64'($urandom) & 64'h3fff_f000);
    end
    if ($urandom_range(99) < 4) begin
      // Nothing mapped
    end else if (rc.s_mode == MODE_SV39 && rc.g_mode == MODE_SV39 && $urandom_range(99) < 4) begin
      map_s(rc.s_root, rc.s_mode, 1'b1, rc.g_root, rc.g_mode, va, random_ppn(0) | (PPN_W'(1) << 29),
            0, V | R | W | X | U | A | D, '0);
    end else begin
      logic [63:0] gf;
      gf = random_flags(1'b1);
      if (rc.s_mode == MODE_BARE) begin
        map_g(rc.g_root, rc.g_mode, addr_t'({va[63:12], 12'h000}), random_ppn(g_level), g_level,
              gf);
        guest_data_next = guest_data_next + 56'h4000_0000;
      end else begin
        addr_t gpa;
        gpa = map_guest(rc, va, vs_level, random_flags(1'b0), g_level, gf);
        if ($urandom_range(99) < 3)
          err_word[word(find_s(rc.s_root, rc.s_mode, 1'b1, rc.g_mode, va, vs_level))] = 1;
        if ($urandom_range(99) < 5)
          race_word[word(find_s(rc.s_root, rc.s_mode, 1'b1, rc.g_mode, va, vs_level))] = 1;
      end
    end
    random_ctx_bits(rc);
    r = make_req(rc, va, random_access(), 1'($urandom_range(1)), MSHR_ID_W'(k));
    r.hlvx = r.access == ACC_LOAD && $urandom_range(9) == 0;
    queue[$urandom_range(NUM_HARTS-1)].push_back(r);
  end
  wait_idle(2_000_000);
  end_test("random two-stage", mark);
endtask

task automatic test_purge_scopes();
  int unsigned       mark;
  pt_wctx_t          s1;
  pt_wctx_t          s2;
  pt_wctx_t          v5;
  pt_wctx_t          v6;
  pt_action_t        acts[$];
  logic [DSEQ_W-1:0] dseq;
  int unsigned       vs_virt;
  int unsigned       vs_plain;
  int unsigned       g_all;
  int unsigned       nest_all;
  int unsigned       nest_six;
  begin_test("walk-cache purges by scope, nested and G-stage entries kept", mark);
  do_reset();
  dseq = '0;
  warm_caches(s1, s2, v5, v6);
  if (nest_entries(5) == 0 || nest_entries(6) == 0 || g_entries(5) == 0 || g_entries(6) == 0)
    fail("warm-up left no nested or G-stage entries");

  // Scope S actions keep every V=1, G-stage and nested entry
  vs_virt  = vs_entries(1, -1, -1);
  g_all    = g_entries(-1);
  nest_all = nest_entries(-1);
  acts = '{action(SD_ASID, 1'b0, 1'b0, 1, 0)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (vs_entries(1, -1, -1) != vs_virt || g_entries(-1) != g_all || nest_entries(-1) != nest_all)
    fail("scope S ASID purge removed V=1, G-stage or nested entries");
  acts = '{action(SD_ALL, 1'b0, 1'b0, 0, 0)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (vs_entries(1, -1, -1) != vs_virt || g_entries(-1) != g_all || nest_entries(-1) != nest_all)
    fail("scope S ALL purge removed V=1, G-stage or nested entries");

  // Scope VS ASID of VMID 5: its V=1 and nested entries, never the G stage
  nest_six = nest_entries(6);
  acts = '{action(SD_ASID, 1'b1, 1'b0, 1, 5)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (vs_entries(1, 5, 1) != 0 || nest_entries(5) != 0)
    fail("scope VS ASID purge left V=1 or nested entries of VMID 5");
  if (g_entries(-1) != g_all || nest_entries(6) != nest_six || vs_entries(1, 6, -1) == 0)
    fail("scope VS ASID purge removed G-stage entries or entries of VMID 6");

  // Scope VS ALL of VMID 6: its V=1 and nested entries, never the G stage
  acts = '{action(SD_ALL, 1'b1, 1'b0, 0, 6)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (vs_entries(1, 6, -1) != 0 || nest_entries(6) != 0)
    fail("scope VS ALL purge left V=1 or nested entries of VMID 6");
  if (g_entries(-1) != g_all) fail("scope VS ALL purge removed G-stage entries");

  // GPA with every: nested entries of every VMID, nothing else
  for (int k = 0; k < 3; k++) begin
    queue[2].push_back(make_req(v5, 64'h80_0000_0000 * k + 64'h4000_0000, ACC_LOAD, 1'b1, 0));
    queue[3].push_back(make_req(v6, 64'h80_0000_0000 * k + 64'h4000_0000, ACC_LOAD, 1'b1, 0));
  end
  wait_idle();
  vs_virt = vs_entries(1, -1, -1);
  vs_plain = vs_entries(0, -1, -1);
  g_all   = g_entries(-1);
  if (nest_entries(5) == 0 || nest_entries(6) == 0) fail("second warm-up left no nested entries");
  acts = '{action(SD_GPA, 1'b1, 1'b1, 0, 5)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (nest_entries(-1) != 0) fail("GPA purge with every left nested entries");
  if (vs_entries(1, -1, -1) != vs_virt || vs_entries(0, -1, -1) != vs_plain
      || g_entries(-1) != g_all)
    fail("GPA purge with every removed VS-stage or G-stage entries");
  end_test("walk-cache purges by scope, nested and G-stage entries kept", mark);
endtask

task automatic test_purge_addr();
  int unsigned       mark;
  pt_wctx_t          c;
  pt_fill_t          got;
  pt_action_t        acts[$];
  logic [63:0]       va;
  addr_t             gpa;
  int unsigned       prior;
  logic [DSEQ_W-1:0] dseq;
  begin_test("ADDR purge keeps the walk caches", mark);
  do_reset();
  dseq = '0;

  // Three pages under one VS leaf table and one G leaf table
  c   = two_stage_ctx(MODE_SV48, MODE_SV48, 16'h41, 14'h7);
  va  = 64'h23_4567_8000;
  gpa = map_guest(c, va, 0, V | R | U | A | D, 0, V | R | U | A | D);
  for (int k = 1; k < 3; k++) begin
    map_s(c.s_root, MODE_SV48, 1'b1, c.g_root, c.g_mode, va + 64'h1000 * k,
          PPN_W'((gpa >> 12) + k), 0, V | R | U | A | D, '0);
    map_g(c.g_root, c.g_mode, gpa + 56'h1000 * k, random_ppn(0), 0, V | R | U | A | D);
  end

  // Cold walk, then a warm one to show the caches hold every level
  walk_one(0, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("cold walk", got, PG_4K);
  prior = reads;
  walk_one(0, make_req(c, va + 64'h1000, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("warm walk before the purge", got, PG_4K);
  if (reads - prior != leaf_reads(c))
    fail($sformatf("warm walk before the purge read %0d PTEs, expected %0d", reads - prior,
                   leaf_reads(c)));

  // ADDR over all three pages in scope VS of VMID 7, with and without the
  // ASID, and in scope S
  acts = '{
      action(SD_ADDR, 1'b1, 1'b0, 0, 7),
      action(SD_ADDR, 1'b1, 1'b0, 16'h41, 7),
      action(SD_ADDR, 1'b0, 1'b0, 0, 0)
  };
  acts[1].use_asid = 1'b1;
  foreach (acts[i]) begin
    acts[i].vpn   = FULL_VPN_W'(va >> 12);
    acts[i].pages = 10'd3;
  end
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);

  // Leaf PTEs only, as before the purge
  prior = reads;
  walk_one(0, make_req(c, va + 64'h2000, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("walk after the purge", got, PG_4K);
  if (reads - prior != leaf_reads(c))
    fail($sformatf("walk after the ADDR purge read %0d PTEs, expected %0d", reads - prior,
                   leaf_reads(c)));
  end_test("ADDR purge keeps the walk caches", mark);
endtask

// ===========================================================================
// Walks of an earlier context
// ===========================================================================
// Walks the hart's registers no longer describe answer as before and leave
// no walk-cache entry
task automatic test_context_change();
  int unsigned mark;
  pt_wctx_t    c;
  pt_wctx_t    moved;
  pt_wctx_t    other;
  pt_wctx_t    v;
  pt_wctx_t    v_moved;
  logic [63:0] va;
  begin_test("context change withdraws the walk-cache fill right", mark);
  do_reset();
  lat_min = 80;
  lat_max = 80;

  // Change in mid-walk: the root moves under the same ASID. Hart 1 keeps its
  // context and fills.
  c           = single_ctx(MODE_SV48, 16'hc1);
  other       = single_ctx(MODE_SV48, 16'hc2);
  moved       = c;
  moved.s_root = alloc_host(1, 1);
  va          = 64'h12_4000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  map_s(other.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  queue[0].push_back(make_req(c, va, ACC_LOAD, 1'b0, 0));
  queue[1].push_back(make_req(other, va, ACC_LOAD, 1'b0, 0));
  repeat (20) @(posedge clk);
  if (!busy[0]) fail("walk of hart 0 not taken");
  csr_force[0]  = csr_of(moved);
  csr_forced[0] = 1'b1;
  wait_idle();
  expect_leaf("walk across the change", last_rsp[0], PG_4K);
  if (vs_entries(0, -1, 16'hc1) != 0) fail("walk of a changed context filled the VS cache");
  if (vs_entries(0, -1, 16'hc2) == 0) fail("walk of an unchanged hart filled nothing");

  // Asked after the change, while the hart's registers hold another root
  va = 64'h13_4000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  queue[0].push_back(make_req(c, va, ACC_LOAD, 1'b0, 1));
  wait_idle();
  expect_leaf("walk asked after the change", last_rsp[0], PG_4K);
  if (vs_entries(0, -1, 16'hc1) != 0) fail("walk asked after the change filled the VS cache");

  // Once the context is live again the same walk fills
  csr_forced[0] = 1'b0;
  va = 64'h14_4000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  queue[0].push_back(make_req(c, va, ACC_LOAD, 1'b0, 2));
  wait_idle();
  if (vs_entries(0, -1, 16'hc1) == 0) fail("walk of the live context filled nothing");

  // Change while the request waits for a slot: every slot is busy with other
  // harts, and the request is taken only after the change
  c  = single_ctx(MODE_SV48, 16'hc3);
  moved = c;
  moved.asid = 16'hc4;
  for (int h = 1; h <= WALK_SLOTS; h++) begin
    va = 64'h4000_0000 * (h + 40);
    map_s(other.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[h].push_back(make_req(other, va, ACC_LOAD, 1'b0, 3));
  end
  repeat (6) @(posedge clk);
  va = 64'h15_4000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  queue[0].push_back(make_req(c, va, ACC_LOAD, 1'b0, 4));
  repeat (4) @(posedge clk);
  if (!dut.head_valid[0]) fail("request of hart 0 did not wait for a slot");
  csr_force[0]  = csr_of(moved);
  csr_forced[0] = 1'b1;
  wait_idle();
  expect_leaf("walk taken after the change", last_rsp[0], PG_4K);
  if (vs_entries(0, -1, 16'hc3) != 0) fail("walk taken after the change filled the VS cache");
  csr_forced[0] = 1'b0;

  // Change and change back in mid-walk: the answer stands, fills may or may not
  c  = single_ctx(MODE_SV39, 16'hc5);
  moved = c;
  moved.s_mode = MODE_SV48;
  va = 64'h16_4000_0000;
  map_s(c.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  queue[0].push_back(make_req(c, va, ACC_LOAD, 1'b0, 5));
  repeat (20) @(posedge clk);
  csr_force[0]  = csr_of(moved);
  csr_forced[0] = 1'b1;
  @(posedge clk);
  csr_forced[0] = 1'b0;
  wait_idle();
  expect_leaf("walk across a change and back", last_rsp[0], PG_4K);

  // Two-stage walk whose hgatp moves to another root under the same VMID:
  // no VS, G or nested entry
  if (HYP) begin
    v = two_stage_ctx(MODE_SV48, MODE_SV48, 16'hc6, 14'h1c);
    v_moved = v;
    v_moved.g_root = alloc_host(4, 4);
    va = 64'h17_4000_0000;
    void'(map_guest(v, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
    queue[2].push_back(make_req(v, va, ACC_LOAD, 1'b1, 6));
    repeat (20) @(posedge clk);
    csr_force[2]  = csr_of(v_moved);
    csr_forced[2] = 1'b1;
    wait_idle();
    expect_leaf("two-stage walk across the change", last_rsp[2], PG_4K);
    if (vs_entries(1, 14'h1c, -1) + g_entries(14'h1c) + nest_entries(14'h1c) != 0) begin
      fail("two-stage walk of a changed context filled the walk caches");
    end
    csr_forced[2] = 1'b0;
  end

  lat_min = 5;
  lat_max = 60;
  end_test("context change withdraws the walk-cache fill right", mark);
endtask

// A walk asked for a context that is no longer live meets walk-cache entries
// of the new tables under the same ASID, and must read its own tables
task automatic test_context_reuse_hits();
  int unsigned mark;
  pt_wctx_t    c;
  pt_wctx_t    moved;
  logic [63:0] va;
  begin_test("walk of an earlier context hits no entry of the reused ASID", mark);
  do_reset();

  c            = single_ctx(MODE_SV48, 16'hc8);
  moved        = c;
  moved.s_root = alloc_host(1, 1);
  va           = 64'h18_4000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  map_s(moved.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);

  // The new tables fill the VS cache under the reused ASID
  csr_force[0]  = csr_of(moved);
  csr_forced[0] = 1'b1;
  queue[0].push_back(make_req(moved, va, ACC_LOAD, 1'b0, 0));
  wait_idle();
  if (vs_entries(0, -1, 16'hc8) == 0) fail("walk of the live context filled nothing");

  // The old context's walk of the same page and of a neighbour
  queue[0].push_back(make_req(c, va, ACC_LOAD, 1'b0, 1));
  wait_idle();
  expect_leaf("walk of the earlier context", last_rsp[0], PG_4K);
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000, random_ppn(0), 0, V | R | A, '0);
  map_s(moved.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000, random_ppn(0), 0, V | R | A,
        '0);
  queue[0].push_back(make_req(c, va + 64'h1000, ACC_LOAD, 1'b0, 2));
  wait_idle();
  expect_leaf("neighbour walk of the earlier context", last_rsp[0], PG_4K);

  // Two-stage: the guest's hgatp moves to a copy of its G-stage tables
  // whose leaves differ, under the same VMID
  if (HYP) begin
    pt_wctx_t v;
    pt_wctx_t v_moved;
    v  = two_stage_ctx(MODE_SV48, MODE_SV48, 16'hc9, 14'h1d);
    va = 64'h19_4000_0000;
    void'(map_guest(v, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
    v_moved = two_stage_ctx(MODE_SV48, MODE_SV48, 16'hc9, 14'h1d);
    void'(map_guest(v_moved, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
    csr_force[2]  = csr_of(v_moved);
    csr_forced[2] = 1'b1;
    queue[2].push_back(make_req(v_moved, va, ACC_LOAD, 1'b1, 3));
    wait_idle();
    if (g_entries(14'h1d) + nest_entries(14'h1d) == 0) fail("two-stage walk filled nothing");
    queue[2].push_back(make_req(v, va, ACC_LOAD, 1'b1, 4));
    wait_idle();
    expect_leaf("two-stage walk of the earlier context", last_rsp[2], PG_4K);
    csr_forced[2] = 1'b0;
  end

  csr_forced[0] = 1'b0;
  end_test("walk of an earlier context hits no entry of the reused ASID", mark);
endtask

// A slice passes one request per cycle while the walker has free slots, and
// several slices pass theirs in the same cycle
task automatic test_skid_throughput();
  int unsigned mark;
  pt_wctx_t    c;
  logic [63:0] va;
  begin_test("one request per cycle per slice while the walker is free", mark);
  do_reset();
  c          = single_ctx(MODE_SV48, 16'hd1);
  burst_mode = 1;
  for (int h = 0; h < NUM_HARTS; h++) begin
    take_cycle[h].delete();
  end
  for (int k = 0; k < 4; k++) begin
    va = 64'h21_4000_0000 + 64'h1000 * k;
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[3].push_back(make_req(c, va, ACC_LOAD, 1'b0, MSHR_ID_W'(k)));
  end
  wait_idle();
  if (take_cycle[3].size() != 4) begin
    fail($sformatf("hart 3 passed %0d requests, expected 4", take_cycle[3].size()));
  end else begin
    for (int k = 1; k < 4; k++) begin
      if (take_cycle[3][k] != take_cycle[3][0] + k) begin
        fail($sformatf("request %0d of hart 3 passed %0d cycles after the first, expected %0d", k,
                       take_cycle[3][k] - take_cycle[3][0], k));
      end
    end
  end

  for (int h = 4; h < 12; h++) begin
    va = 64'h22_4000_0000 + 64'h1000 * h;
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[h].push_back(make_req(c, va, ACC_LOAD, 1'b0, 0));
  end
  wait_idle();
  for (int h = 5; h < 12; h++) begin
    if (take_cycle[h].size() != 1 || take_cycle[h][0] != take_cycle[4][0]) begin
      fail($sformatf("request of hart %0d not passed in the cycle of hart 4's", h));
    end
  end
  burst_mode = 0;
  end_test("one request per cycle per slice while the walker is free", mark);
endtask

// Every slot busy with the walks of harts 1 to 8
task automatic fill_slots(input pt_wctx_t c, input logic [63:0] base);
  for (int h = 1; h <= WALK_SLOTS; h++) begin
    logic [63:0] va;
    va = base + 64'h4000_0000 * h;
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[h].push_back(make_req(c, va, ACC_LOAD, 1'b0, 1));
  end
  repeat (WALK_SLOTS + 6) @(posedge clk);
  if (dut.busy_q != '1) fail("slots not all busy");
endtask

// A request of an older epoch of its slice is answered RETRY from the skid
// buffer, without a slot and so without a memory read or walk-cache access
task automatic test_stale_epoch();
  int unsigned  mark;
  pt_wctx_t     c;
  pt_walk_req_t r;
  logic [63:0]  va;
  int unsigned  takes;
  int unsigned  events;
  longint       start;
  begin_test("requests of an older epoch answered RETRY without a walk", mark);
  do_reset();
  lat_min = 200;
  lat_max = 200;
  c = single_ctx(MODE_SV48, 16'hd2);
  va = 64'h23_4000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  stale_ok[0] = 1;

  // Epoch moves while the request waits for a slot
  fill_slots(c, 64'h30_0000_0000);
  takes  = slot_takes[0];
  events = stale_events[0];
  queue[0].push_back(make_req(c, va, ACC_LOAD, 1'b0, 5));
  repeat (4) @(posedge clk);
  if (!dut.head_valid[0]) fail("request of hart 0 not waiting in its skid buffer");
  walk_epoch[0] = walk_epoch[0] + 1'b1;
  start = cycle;
  while (busy[0] && cycle - start < 8) @(posedge clk);
  if (busy[0]) fail("stale request not answered within 8 cycles");
  wait_idle();
  if (last_rsp[0].result != RES_RETRY || last_rsp[0].id != 5) begin
    fail($sformatf("buffered request answered %s id %0d, expected RETRY id 5",
                   last_rsp[0].result.name(), last_rsp[0].id));
  end
  if (slot_takes[0] != takes) fail("stale request took a slot");
  if (stale_events[0] != events + 1) begin
    fail($sformatf("%0d stale pulses, expected 1", stale_events[0] - events));
  end

  // Older epoch already when it arrives, with free slots
  takes  = slot_takes[0];
  events = stale_events[0];
  r = make_req(c, va, ACC_LOAD, 1'b0, 6);
  r.epoch = walk_epoch[0] - 1'b1;
  walk_one(0, r, last_rsp[0]);
  if (last_rsp[0].result != RES_RETRY) fail("request of an older epoch walked");
  if (slot_takes[0] != takes || stale_events[0] != events + 1) begin
    fail("request of an older epoch took a slot or missed its stale pulse");
  end

  // Current epoch: walked as usual
  lat_min = 5;
  lat_max = 60;
  takes  = slot_takes[0];
  events = stale_events[0];
  r = make_req(c, va, ACC_LOAD, 1'b0, 7);
  r.epoch = walk_epoch[0];
  walk_one(0, r, last_rsp[0]);
  expect_leaf("request of the current epoch", last_rsp[0], PG_4K);
  if (slot_takes[0] != takes + 1 || stale_events[0] != events) begin
    fail("request of the current epoch not walked");
  end

  // Epoch moves in the first cycle the request could take a free slot
  takes  = slot_takes[0];
  events = stale_events[0];
  r = make_req(c, va, ACC_LOAD, 1'b0, 4);
  r.epoch = walk_epoch[0];
  queue[0].push_back(r);
  @(posedge clk iff (walk_valid[0] && walk_ready[0]));
  #0.1 walk_epoch[0] = walk_epoch[0] + 1'b1;
  wait_idle();
  if (last_rsp[0].result != RES_RETRY || slot_takes[0] != takes
      || stale_events[0] != events + 1) begin
    fail("request whose epoch moved as it reached the head walked");
  end

  // Four bumps bring the count back to the request's own value
  lat_min = 200;
  lat_max = 200;
  fill_slots(c, 64'h38_0000_0000);
  takes = slot_takes[0];
  r = make_req(c, va, ACC_LOAD, 1'b0, 3);
  r.epoch = walk_epoch[0];
  queue[0].push_back(r);
  repeat (4) @(posedge clk);
  for (int k = 0; k < 4; k++) begin
    walk_epoch[0] = walk_epoch[0] + 1'b1;
    @(posedge clk);
  end
  wait_idle();
  if (last_rsp[0].result != RES_RETRY || slot_takes[0] != takes) begin
    fail("request held across a wrapped epoch walked");
  end

  walk_epoch[0] = '0;
  repeat (2) @(posedge clk);
  stale_ok[0] = 0;
  lat_min     = 5;
  lat_max     = 60;
  end_test("requests of an older epoch answered RETRY without a walk", mark);
endtask

// A slice that holds its results back stops only its own results
task automatic test_credits();
  int unsigned mark;
  pt_wctx_t    c;
  logic [63:0] va;
  int unsigned waiting;
  begin_test("results sent only against credits, a full slice holds up no other", mark);
  do_reset();
  c           = single_ctx(MODE_SV48, 16'hd3);
  burst_mode  = 1;
  rsp_hold[3] = 1;
  for (int k = 0; k < 4; k++) begin
    va = 64'h24_4000_0000 + 64'h1000 * k;
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[3].push_back(make_req(c, va, ACC_LOAD, 1'b0, MSHR_ID_W'(k)));
  end
  for (int k = 0; k < 3; k++) begin
    va = 64'h25_4000_0000 + 64'h1000 * k;
    map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
    queue[4].push_back(make_req(c, va, ACC_LOAD, 1'b0, MSHR_ID_W'(k)));
  end
  repeat (400) @(posedge clk);
  if (rsp_buffered[3] != WALK_RSP_BUF) begin
    fail($sformatf("held slice has %0d results, expected %0d", rsp_buffered[3], WALK_RSP_BUF));
  end
  waiting = 0;
  for (int s = 0; s < WALK_SLOTS; s++) begin
    waiting += dut.done_q[s] && dut.hart_q[s] == HART_W'(3);
  end
  if (waiting != 2) fail($sformatf("%0d results of hart 3 wait in slots, expected 2", waiting));
  if (busy[4]) fail("walks of hart 4 held up by the full slice of hart 3");
  rsp_hold[3] = 0;
  wait_idle();
  burst_mode = 0;
  end_test("results sent only against credits, a full slice holds up no other", mark);
endtask

// A purge withdraws the walk-cache fill right of a request that waits in a
// skid buffer, without ending it
task automatic test_skid_purge();
  int unsigned       mark;
  pt_wctx_t          c;
  pt_wctx_t          other;
  pt_action_t        acts  [$];
  logic        [63:0] va;
  logic [DSEQ_W-1:0] dseq;
  begin_test("request held in a skid buffer at a purge fills no walk cache", mark);
  do_reset();
  lat_min = 200;
  lat_max = 200;
  c       = single_ctx(MODE_SV48, 16'hd4);
  other   = single_ctx(MODE_SV48, 16'hd5);
  va      = 64'h26_4000_0000;
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  map_s(c.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000, random_ppn(0), 0, V | R | A, '0);
  fill_slots(other, 64'h40_0000_0000);
  queue[0].push_back(make_req(c, va, ACC_LOAD, 1'b0, 2));
  repeat (4) @(posedge clk);
  if (!dut.head_valid[0]) fail("request of hart 0 not waiting in its skid buffer");
  dseq = done_dseq + 1'b1;
  acts = '{action(SD_ASID, 1'b0, 1'b0, 16'h77, 0)};
  send_purge(dseq, acts, '0);
  wait_idle();
  expect_leaf("walk held in the skid buffer at the purge", last_rsp[0], PG_4K);
  if (vs_entries(0, -1, 16'hd4) != 0) begin
    fail("request held in the skid buffer at a purge filled the VS cache");
  end

  // Asked after the purge, the neighbour fills
  lat_min = 5;
  lat_max = 60;
  queue[0].push_back(make_req(c, va + 64'h1000, ACC_LOAD, 1'b0, 3));
  wait_idle();
  expect_leaf("walk asked after the purge", last_rsp[0], PG_4K);
  if (vs_entries(0, -1, 16'hd4) == 0) fail("walk asked after the purge filled nothing");
  end_test("request held in a skid buffer at a purge fills no walk cache", mark);
endtask

// ===========================================================================
// Five-level modes
// ===========================================================================
localparam pt_mode_e MODES[4] = '{MODE_BARE, MODE_SV39, MODE_SV48, MODE_SV57};

// Guest physical addresses of one 256 TiB frame of Sv57x4 each, apart from
// the guest tables and data pages that the other helpers place below 2^41
function automatic gaddr_t far_gpa(input int unsigned frame, input gaddr_t offset);
  return (gaddr_t'(frame) << 48) | offset;
endfunction

// A VS-stage leaf that names a given guest page
function automatic void map_vs_leaf(input pt_wctx_t c, input logic [63:0] va, input gaddr_t gpa,
                                    input int level, input logic [63:0] flags);
  map_s(c.s_root, c.s_mode, 1'b1, c.g_root, c.g_mode, va, PPN_W'(gpa >> 12), level, flags, '0);
endfunction

// A VA that the mode takes, with bits from 12 up to the top of the mode
function automatic logic [63:0] mode_va(input pt_mode_e mode, input int unsigned k);
  unique case (mode)
    MODE_SV39: return 64'h0000_0020_0000_0000 + 64'h4000_0000 * k + 64'h5000;
    MODE_SV48: return 64'h0000_5a00_0000_0000 + 64'h4000_0000 * k + 64'h6000;
    default:   return 64'h00d3_5a00_0000_0000 + 64'h4000_0000 * k + 64'h7000;
  endcase
endfunction

task automatic test_mode_pairs();
  int unsigned mark;
  begin_test("every VS-stage mode over every G-stage mode", mark);
  foreach (MODES[si]) begin
    foreach (MODES[gi]) begin
      pt_wctx_t    c;
      pt_fill_t    got;
      logic [63:0] va;
      int          vs_level;
      int          g_level;
      c = two_stage_ctx(MODES[si], MODES[gi], ASID_W'(16'h300 + 4 * si + gi), 14'h100 + 4 * si + gi);
      for (int k = 0; k < 4; k++) begin
        vs_level = MODES[si] == MODE_BARE ? 0 : k % 3;
        g_level  = MODES[gi] == MODE_BARE ? 0 : (k + 1) % 3;
        if (MODES[si] != MODE_BARE) begin
          va = mode_va(MODES[si], k);
          void'(map_guest(c, va, vs_level, V | R | W | X | U | A | D, g_level,
                          V | R | W | X | U | A | D));
        end else begin
          // The guest physical address is the VA, up to the width of the G stage
          unique case (MODES[gi])
            MODE_BARE: va = 64'h00ab_0000_0000_0000 + 64'h4000_0000 * k + 64'h3000;
            MODE_SV39: va = guest_data_next + 64'h3000;
            MODE_SV48: va = 64'h0003_4000_0000_0000 + 64'h4000_0000 * k + 64'h3000;
            default:   va = 64'h0712_0000_0000_0000 + 64'h4000_0000 * k + 64'h3000;
          endcase
          guest_data_next = guest_data_next + 56'h4000_0000;
          if (MODES[gi] != MODE_BARE) begin
            map_g(c.g_root, c.g_mode, {va[63:12], 12'h000}, random_ppn(g_level), g_level,
                  V | R | W | X | U | A | D);
          end
        end
        walk_one(k, make_req(c, va, k == 2 ? ACC_STORE : ACC_LOAD, 1'b1, 3'(k)), got);
        if (got.result != RES_LEAF) begin
          fail($sformatf("%s over %s: walk %0d answered %s", MODES[si].name(), MODES[gi].name(),
                         k, got.result.name()));
        end
      end
    end
  end
  end_test("every VS-stage mode over every G-stage mode", mark);
endtask

// A fault at each level of each stage of Sv57 over Sv57x4, each in a context
// of its own, so that no change of the tables meets a walk-cache entry
task automatic test_level_faults();
  int unsigned mark;
  pt_fill_t    got;
  logic [63:0] va;
  begin_test("faults at every level of Sv57 and Sv57x4", mark);
  for (int level = 4; level >= 0; level--) begin
    pt_wctx_t c;
    gaddr_t   table_gpa;

    // Single stage: invalid PTE
    c  = single_ctx(MODE_SV57, ASID_W'(16'h400 + level));
    va = mode_va(MODE_SV57, level);
    map_s(c.s_root, MODE_SV57, 1'b0, '0, MODE_BARE, va, random_ppn(0), level, R | A, '0);
    walk_one(0, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
    expect_fault($sformatf("Sv57 invalid PTE at level %0d", level), got, FLT_PAGE, 0, 0);

    // VS stage: invalid PTE
    c = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h410, 14'h200 + level);
    map_s(c.s_root, MODE_SV57, 1'b1, c.g_root, c.g_mode, va, random_ppn(0), level, R | A, '0);
    walk_one(1, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
    expect_fault($sformatf("VS invalid PTE at level %0d", level), got, FLT_PAGE, 0, 0);

    // G stage of a VS table page: the walk of the VS root ends at this level
    c = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h420, 14'h210 + level);
    void'(map_guest(c, va, 0, V | R | U | A, 0, V | R | U | A));
    table_gpa = gaddr_t'(c.s_root) << 12;
    map_g(c.g_root, MODE_SV57, table_gpa, '0, level, '0);
    walk_one(2, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
    expect_fault($sformatf("G invalid PTE at level %0d for a VS table", level), got, FLT_GUEST, 0,
                 1);
    if (got.fault.gpa != table_gpa + gaddr_t'(((va >> 48) & 64'h1ff) * 8)) begin
      fail($sformatf("implicit gpa %h, root table %h", got.fault.gpa, table_gpa));
    end

    // G stage of the data page, far from the tables
    c = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h430, 14'h220 + level);
    map_vs_leaf(c, va, far_gpa(5, 48'h1234_5678_9000), 0, V | R | W | X | U | A | D);
    map_g(c.g_root, MODE_SV57, far_gpa(5, 48'h1234_5678_9000), '0, level, '0);
    walk_one(3, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
    expect_fault($sformatf("G invalid PTE at level %0d for the data page", level), got, FLT_GUEST,
                 1, 0);
    if (got.fault.gpa != far_gpa(5, 48'h1234_5678_9000)) begin
      fail($sformatf("gpa %h", got.fault.gpa));
    end
  end

  // Misaligned 256 TiB leaves
  begin
    pt_wctx_t c;
    va = mode_va(MODE_SV57, 7);
    c  = single_ctx(MODE_SV57, 16'h440);
    map_s(c.s_root, MODE_SV57, 1'b0, '0, MODE_BARE, va, random_ppn(4) | 44'h200, 4,
          V | R | W | A | D, '0);
    walk_one(4, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
    expect_fault("Sv57 misaligned 256 TiB leaf", got, FLT_PAGE, 0, 0);
    c = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h441, 14'h230);
    map_vs_leaf(c, va, far_gpa(3, 48'h0000_0040_0000), 4, V | R | W | X | U | A | D);
    walk_one(5, make_req(c, va, ACC_LOAD, 1'b0, 0), got);
    expect_fault("VS misaligned 256 TiB leaf", got, FLT_PAGE, 0, 0);
    c = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h442, 14'h231);
    map_vs_leaf(c, va, far_gpa(3, 48'h0000_0040_0000), 0, V | R | W | X | U | A | D);
    map_g(c.g_root, MODE_SV57, far_gpa(3, 48'h0000_0040_0000), random_ppn(4) | 44'h1, 4,
          V | R | W | X | U | A | D);
    walk_one(6, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
    expect_fault("G misaligned 256 TiB leaf", got, FLT_GUEST, 1, 0);
  end
  end_test("faults at every level of Sv57 and Sv57x4", mark);
endtask

// Sv57 over Sv57x4 with every VS table and the data page in a 256 TiB frame
// of its own, so that no G-stage walk hits the G-stage cache: five G-stage
// walks of five reads and five VS reads for the tables, five for the page
task automatic test_cold_walk();
  int unsigned      mark;
  pt_wctx_t         c;
  pt_fill_t         got;
  logic      [63:0] va;
  gaddr_t           table_gpa [5];
  addr_t            table_pa  [5];
  gaddr_t           data_gpa;
  int unsigned      prior;
  begin_test("cold Sv57 over Sv57x4 walk reads 35 PTEs", mark);
  c        = two_stage_ctx(MODE_BARE, MODE_SV57, 16'h450, 14'h240);
  va       = 64'h00c7_1234_5678_9000;
  data_gpa = far_gpa(7, 48'h0abc_def0_1000);
  for (int level = 4; level >= 0; level--) begin
    table_gpa[level] = far_gpa(5 - level, 48'h0000_0010_0000 * (level + 1));
    table_pa[level]  = addr_t'(alloc_host(1, 1)) << 12;
    map_g(c.g_root, MODE_SV57, table_gpa[level], PPN_W'(table_pa[level] >> 12), 0,
          V | R | W | U | A | D);
  end
  for (int level = 4; level >= 0; level--) begin
    logic [63:0] entry;
    entry = level == 0 ? pte(PPN_W'(data_gpa >> 12), V | R | W | X | U | A | D)
        : pte(PPN_W'(table_gpa[level-1] >> 12), V);
    wr(table_pa[level] + addr_t'(((va >> (12 + 9 * level)) & 64'h1ff) * 8), entry);
  end
  map_g(c.g_root, MODE_SV57, data_gpa, random_ppn(0), 0, V | R | W | X | U | A | D);
  c.s_mode = MODE_SV57;
  c.s_root = PPN_W'(table_gpa[4] >> 12);
  prior    = reads;
  walk_one(0, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("cold Sv57 over Sv57x4", got, PG_4K);
  $display("[%0d] cold Sv57 over Sv57x4 walk: %0d cycles, %0d PTE reads", cycle, last_latency,
           reads - prior);
  if (reads - prior != 35) fail($sformatf("cold walk read %0d PTEs, expected 35", reads - prior));
  end_test("cold Sv57 over Sv57x4 walk reads 35 PTEs", mark);
endtask

// vsatp Bare over Sv57x4: the 16 KiB root indexed by GPA[58:48], bit 58
// valid, bits 63:59 a guest-page fault with the whole address
task automatic test_sv57x4_bare();
  int unsigned mark;
  pt_wctx_t    c;
  pt_wctx_t    c48;
  pt_wctx_t    c39;
  pt_wctx_t    cb;
  pt_fill_t    got;
  logic [63:0] va;
  int unsigned prior;
  begin_test("Sv57x4 root index and guest address width", mark);
  c   = two_stage_ctx(MODE_BARE, MODE_SV57, 16'h460, 14'h250);
  c48 = two_stage_ctx(MODE_BARE, MODE_SV48, 16'h461, 14'h251);
  c39 = two_stage_ctx(MODE_BARE, MODE_SV39, 16'h462, 14'h252);
  cb  = two_stage_ctx(MODE_BARE, MODE_BARE, 16'h463, 14'h253);

  // Every value of the two top index bits, each with a 256 TiB leaf at the
  // same index less those bits that a walk dropping them would take
  for (int top = 0; top < 4; top++) begin
    va = (64'(top) << 57) | 64'h0045_6789_a000 | (64'h1 << 56);
    if (top != 0) begin
      map_g(c.g_root, MODE_SV57, {7'd0, 2'd0, va[56:0]}, random_ppn(4), 4, V | R | U | A | D);
    end
    map_g(c.g_root, MODE_SV57, va, random_ppn(0), 0, V | R | W | U | A | D);
    prior = reads;
    walk_one(top, make_req(c, va, ACC_LOAD, 1'b1, 3'(top)), got);
    expect_leaf($sformatf("GPA[58:57] %0d", top), got, PG_4K);
    if (reads - prior != 5) fail($sformatf("root index walk read %0d PTEs", reads - prior));
  end

  // A 256 TiB G-stage leaf
  va = 64'h0612_3456_789a_b000;
  map_g(c.g_root, MODE_SV57, va, random_ppn(4), 4, V | R | W | X | U | A | D);
  walk_one(4, make_req(c, va, ACC_STORE, 1'b1, 0), got);
  expect_leaf("Sv57x4 256 TiB leaf", got, PG_256T);

  // Bits above the widths
  for (int b = 59; b < 64; b++) begin
    va = (64'h1 << b) | 64'h0123_4567_8000;
    walk_one(5, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
    expect_fault($sformatf("Sv57x4 GPA bit %0d", b), got, FLT_GUEST, 0, 0);
    if (got.fault.gpa != va) fail($sformatf("tval2 source %h, expected %h", got.fault.gpa, va));
  end
  va = 64'h0400_0000_0000_0000 | 64'h0123_4567_8000;
  walk_one(6, make_req(c48, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("Sv48x4 GPA bit 58", got, FLT_GUEST, 0, 0);
  if (got.fault.gpa != va) fail($sformatf("tval2 source %h, expected %h", got.fault.gpa, va));
  va = 64'h0000_2000_0000_0000 | 64'h0123_4567_8000;
  walk_one(6, make_req(c39, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("Sv39x4 GPA bit 45", got, FLT_GUEST, 0, 0);
  if (got.fault.gpa != va) fail($sformatf("tval2 source %h, expected %h", got.fault.gpa, va));
  va = 64'h0100_0000_0000_0000 | 64'h0123_4567_8000;
  walk_one(7, make_req(cb, va, ACC_LOAD, 1'b1, 0), got);
  expect_fault("G Bare address bit 56", got, FLT_ACCESS, 0, 0);
  end_test("Sv57x4 root index and guest address width", mark);
endtask

// 256 TiB leaves of either stage, alone and over a smaller page
task automatic test_huge_leaves();
  int unsigned mark;
  pt_wctx_t    c;
  pt_fill_t    got;
  logic [63:0] va;
  begin_test("256 TiB leaves in both stages", mark);
  va = mode_va(MODE_SV57, 9);

  c = two_stage_ctx(MODE_SV57, MODE_BARE, 16'h470, 14'h260);
  map_vs_leaf(c, va, far_gpa(2, 0), 4, V | R | W | X | U | A | D);
  walk_one(0, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("VS 256 TiB over G Bare", got, PG_256T);

  c = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h471, 14'h261);
  map_vs_leaf(c, va, far_gpa(2, 0), 4, V | R | W | X | U | A | D);
  map_g(c.g_root, MODE_SV57, far_gpa(2, 0), random_ppn(4), 4, V | R | W | X | U | A | D);
  walk_one(1, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("VS 256 TiB over G 256 TiB", got, PG_256T);
  walk_one(1, make_req(c, va + 64'h0000_1234_5678_0000, ACC_FETCH, 1'b1, 0), got);
  expect_leaf("VS 256 TiB over G 256 TiB, other page", got, PG_256T);

  c = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h472, 14'h262);
  map_vs_leaf(c, va, far_gpa(4, 0), 4, V | R | W | X | U | A | D);
  map_g(c.g_root, MODE_SV57, {va[47:12], 12'h000} | far_gpa(4, 0), random_ppn(1), 1,
        V | R | W | X | U | A | D);
  walk_one(2, make_req(c, va, ACC_STORE, 1'b1, 0), got);
  expect_leaf("VS 256 TiB over G 2 MiB", got, PG_2M);
  if (!got.entry.frag) fail("VS 256 TiB over a 2 MiB G page not marked as a fragment");

  c = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h473, 14'h263);
  map_vs_leaf(c, va, far_gpa(6, 48'h0000_0123_4000), 0, V | R | W | X | U | A | D);
  map_g(c.g_root, MODE_SV57, far_gpa(6, 0), random_ppn(4), 4, V | R | W | X | U | A | D);
  walk_one(3, make_req(c, va, ACC_LOAD, 1'b1, 0), got);
  expect_leaf("VS 4 KiB over G 256 TiB", got, PG_4K);
  if (!got.entry.gbig) fail("4 KiB page over a 256 TiB G page without gbig");
  end_test("256 TiB leaves in both stages", mark);
endtask

// Hits of every bank at each level of a five-level mode. A VA that shares
// the table of level n with an earlier walk hits at level n and reads n PTEs.
function automatic logic [63:0] share_va(input logic [63:0] base, input int level);
  return level == 0 ? base : base ^ (64'h1 << (12 + 9 * (level - 1)));
endfunction

task automatic test_cache_levels();
  int unsigned mark;
  pt_wctx_t    c;
  pt_fill_t    got;
  logic [63:0] base;
  int unsigned prior;
  int unsigned hits_before[8];
  begin_test("walk-cache hits at each level of Sv57 and Sv57x4", mark);

  // VS bank, V=0
  c    = single_ctx(MODE_SV57, 16'h480);
  base = 64'h00a5_2468_1357_9000;
  for (int level = 0; level <= 4; level++) begin
    map_s(c.s_root, MODE_SV57, 1'b0, '0, MODE_BARE, share_va(base, level), random_ppn(0), 0,
          V | R | A, '0);
  end
  walk_one(0, make_req(c, base, ACC_LOAD, 1'b0, 0), got);
  for (int level = 1; level <= 4; level++) begin
    hits_before = vs_look_hits;
    prior       = reads;
    walk_one(0, make_req(c, share_va(base, level), ACC_LOAD, 1'b0, 0), got);
    expect_leaf($sformatf("Sv57 VS hit at level %0d", level), got, PG_4K);
    if (reads - prior != level || vs_look_hits[level] != hits_before[level] + 1) begin
      fail($sformatf("Sv57 walk sharing level %0d read %0d PTEs, %0d hits at that level", level,
                     reads - prior, vs_look_hits[level] - hits_before[level]));
    end
  end

  // G bank, vsatp Bare over Sv57x4
  c    = two_stage_ctx(MODE_BARE, MODE_SV57, 16'h481, 14'h270);
  base = 64'h05a5_2468_1357_9000;
  for (int level = 0; level <= 4; level++) begin
    map_g(c.g_root, MODE_SV57, share_va(base, level), random_ppn(0), 0, V | R | U | A | D);
  end
  walk_one(1, make_req(c, base, ACC_LOAD, 1'b1, 0), got);
  for (int level = 1; level <= 4; level++) begin
    hits_before = g_start_hits;
    prior       = reads;
    walk_one(1, make_req(c, share_va(base, level), ACC_LOAD, 1'b1, 0), got);
    expect_leaf($sformatf("Sv57x4 G hit at level %0d", level), got, PG_4K);
    if (reads - prior != level || g_start_hits[level] != hits_before[level] + 1) begin
      fail($sformatf("Sv57x4 walk sharing level %0d read %0d PTEs, %0d hits at that level", level,
                     reads - prior, g_start_hits[level] - hits_before[level]));
    end
  end

  // Nested bank, Sv57 over Sv57x4
  c    = two_stage_ctx(MODE_SV57, MODE_SV57, 16'h482, 14'h271);
  base = 64'h00a5_2468_1357_9000;
  for (int level = 0; level <= 4; level++) begin
    void'(map_guest(c, share_va(base, level), 0, V | R | U | A | D, 0, V | R | U | A | D));
  end
  walk_one(2, make_req(c, base, ACC_LOAD, 1'b1, 0), got);
  for (int level = 1; level <= 4; level++) begin
    hits_before = nest_look_hits;
    walk_one(2, make_req(c, share_va(base, level), ACC_LOAD, 1'b1, 0), got);
    expect_leaf($sformatf("Sv57 over Sv57x4 nested hit at level %0d", level), got, PG_4K);
    if (nest_look_hits[level] != hits_before[level] + 1) begin
      fail($sformatf("Sv57 over Sv57x4 walk sharing level %0d: %0d nested hits at that level",
                     level, nest_look_hits[level] - hits_before[level]));
    end
  end
  end_test("walk-cache hits at each level of Sv57 and Sv57x4", mark);
endtask

// Entries of one ASID and VMID under another mode of the same stage are
// never hit. The tables differ, so a hit would give the other translation,
// which the reference check catches as well.
task automatic test_cache_modes();
  int unsigned mark;
  pt_wctx_t    a;
  pt_wctx_t    b;
  pt_fill_t    got;
  logic [63:0] va;
  int unsigned prior;
  int unsigned vs_before;
  int unsigned nest_before;
  int unsigned g_before;
  begin_test("no walk-cache hit across modes", mark);

  // VS bank: Sv48 then Sv57, and back
  a  = single_ctx(MODE_SV48, 16'h490);
  b  = single_ctx(MODE_SV57, 16'h490);
  va = 64'h0000_3456_789a_b000;
  map_s(a.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  map_s(b.s_root, MODE_SV57, 1'b0, '0, MODE_BARE, va, random_ppn(0), 0, V | R | A, '0);
  map_s(a.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000, random_ppn(0), 0, V | R | A, '0);
  map_s(b.s_root, MODE_SV57, 1'b0, '0, MODE_BARE, va + 64'h1000, random_ppn(0), 0, V | R | A, '0);
  walk_one(0, make_req(a, va, ACC_LOAD, 1'b0, 0), got);
  prior = reads;
  walk_one(1, make_req(b, va, ACC_LOAD, 1'b0, 0), got);
  if (reads - prior != 5) fail($sformatf("Sv57 walk after Sv48 read %0d PTEs", reads - prior));
  walk_one(1, make_req(b, va + 64'h1000, ACC_LOAD, 1'b0, 0), got);
  prior = reads;
  walk_one(0, make_req(a, va + 64'h1000, ACC_LOAD, 1'b0, 0), got);
  if (reads - prior != 1) fail($sformatf("Sv48 walk read %0d PTEs, expected a level 1 hit",
                                         reads - prior));

  // G bank: Sv48x4 then Sv57x4 under one VMID
  a = two_stage_ctx(MODE_BARE, MODE_SV48, 16'h491, 14'h280);
  b = two_stage_ctx(MODE_BARE, MODE_SV57, 16'h491, 14'h280);
  va = 64'h0002_3456_789a_b000;
  map_g(a.g_root, MODE_SV48, va, random_ppn(0), 0, V | R | U | A | D);
  map_g(b.g_root, MODE_SV57, va, random_ppn(0), 0, V | R | U | A | D);
  walk_one(2, make_req(a, va, ACC_LOAD, 1'b1, 0), got);
  g_before = g_start_hits.sum();
  prior    = reads;
  walk_one(3, make_req(b, va, ACC_LOAD, 1'b1, 0), got);
  if (reads - prior != 5 || g_start_hits.sum() != g_before) begin
    fail($sformatf("Sv57x4 walk after Sv48x4 read %0d PTEs", reads - prior));
  end

  // VS and nested banks: Sv48 then Sv57 over one Sv57x4 G stage
  a = two_stage_ctx(MODE_SV48, MODE_SV57, 16'h492, 14'h281);
  b = a;
  b.s_mode = MODE_SV57;
  b.s_root = alloc_guest(a.g_root, MODE_SV57);
  void'(map_guest(a, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
  void'(map_guest(b, va, 0, V | R | U | A | D, 0, V | R | U | A | D));
  walk_one(4, make_req(a, va, ACC_LOAD, 1'b1, 0), got);
  vs_before   = vs_look_hits.sum();
  nest_before = nest_look_hits.sum();
  walk_one(5, make_req(b, va, ACC_LOAD, 1'b1, 0), got);
  if (vs_look_hits.sum() != vs_before || nest_look_hits.sum() != nest_before) begin
    fail("Sv57 guest walk hit an entry of Sv48");
  end
  end_test("no walk-cache hit across modes", mark);
endtask

// ===========================================================================
// Walk caches tagged by root
// ===========================================================================

// Page k of the shared pages: three 1 GiB regions, four 2 MiB tables in each
function automatic logic [63:0] shared_page(input logic [63:0] base, input int k);
  return base + 64'h4000_0000 * (k % 3) + 64'h20_0000 * ((k / 3) % 4) + 64'h1000 * k;
endfunction

function automatic int unsigned all_hits();
  return vs_look_hits.sum() + nest_look_hits.sum() + g_start_hits.sum();
endfunction

// Walk of a hart over other tables after a walk of another hart under the
// same ASID and VMID. A hart's own entries can serve the later G-stage walks
// of its walk, so the second walk must read and hit exactly as the first,
// which found nothing of the other tables. The reference check catches a
// leaf of the other tables.
task automatic other_root_walks(input string what, input int first, input pt_wctx_t a,
                                input int second, input pt_wctx_t b, input logic [63:0] va,
                                input int unsigned cold_reads, input int unsigned warm_reads);
  pt_fill_t    got;
  int unsigned prior;
  int unsigned hits;
  int unsigned first_reads;
  int unsigned first_hits;

  hits  = all_hits();
  prior = reads;
  walk_one(first, make_req(a, va, ACC_LOAD, a.virt, 0), got);
  expect_leaf($sformatf("%s, hart %0d", what, first), got, PG_4K);
  first_reads = reads - prior;
  first_hits  = all_hits() - hits;
  if (first_reads != cold_reads) begin
    fail($sformatf("%s: cold walk of hart %0d read %0d PTEs, expected %0d", what, first,
                   first_reads, cold_reads));
  end

  hits  = all_hits();
  prior = reads;
  walk_one(second, make_req(b, va, ACC_LOAD, b.virt, 1), got);
  expect_leaf($sformatf("%s, hart %0d", what, second), got, PG_4K);
  if (reads - prior != first_reads || all_hits() - hits != first_hits) begin
    fail($sformatf("%s: hart %0d read %0d PTEs with %0d hits, hart %0d read %0d with %0d",
                   what, second, reads - prior, all_hits() - hits, first, first_reads,
                   first_hits));
  end

  // Each hart still hits the entries of its own tables
  prior = reads;
  walk_one(second, make_req(b, va + 64'h1000, ACC_LOAD, b.virt, 2), got);
  expect_leaf($sformatf("%s, warm walk of hart %0d", what, second), got, PG_4K);
  if (reads - prior != warm_reads) begin
    fail($sformatf("%s: warm walk of hart %0d read %0d PTEs, expected %0d", what, second,
                   reads - prior, warm_reads));
  end
  prior = reads;
  walk_one(first, make_req(a, va + 64'h1000, ACC_LOAD, a.virt, 3), got);
  expect_leaf($sformatf("%s, warm walk of hart %0d", what, first), got, PG_4K);
  if (reads - prior != warm_reads) begin
    fail($sformatf("%s: warm walk of hart %0d read %0d PTEs, expected %0d", what, first,
                   reads - prior, warm_reads));
  end
endtask

// Walk of a hart to the page after the one that another hart walked over
// the same roots. Every non-leaf level of both pages is shared, so the
// second walk reads only its leaves.
task automatic same_root_walks(input string what, input int first, input pt_wctx_t a,
                               input int second, input pt_wctx_t b, input logic [63:0] va,
                               input int unsigned cold_reads, input int unsigned warm_reads);
  pt_fill_t    got;
  int unsigned prior;
  int unsigned hits;

  prior = reads;
  walk_one(first, make_req(a, va, ACC_LOAD, a.virt, 0), got);
  expect_leaf($sformatf("%s, hart %0d", what, first), got, PG_4K);
  if (reads - prior != cold_reads) begin
    fail($sformatf("%s: cold walk of hart %0d read %0d PTEs, expected %0d", what, first,
                   reads - prior, cold_reads));
  end

  hits  = all_hits();
  prior = reads;
  walk_one(second, make_req(b, va + 64'h1000, ACC_LOAD, b.virt, 1), got);
  expect_leaf($sformatf("%s, hart %0d", what, second), got, PG_4K);
  if (reads - prior != warm_reads || all_hits() == hits) begin
    fail($sformatf("%s: hart %0d read %0d PTEs with %0d hits, expected %0d reads", what,
                   second, reads - prior, all_hits() - hits, warm_reads));
  end
endtask

// Two pages of a guest context: va to a fresh guest page, and va + 4 KiB to
// the next guest page, so that both share every non-leaf level of both stages
task automatic map_guest_pair(input pt_wctx_t c, input logic [63:0] va);
  addr_t gpa;
  gpa = map_guest(c, va, 0, V | R | W | U | A | D, 0, V | R | W | U | A | D);
  map_s(c.s_root, c.s_mode, 1'b1, c.g_root, c.g_mode, va + 64'h1000, PPN_W'((gpa >> 12) + 1), 0,
        V | R | W | U | A | D, '0);
  map_g(c.g_root, c.g_mode, gpa + 56'h1000, random_ppn(0), 0, V | R | W | U | A | D);
endtask

// Map under the G stage of b every guest page that a walk of a to va reads:
// the VS tables at their fixed host offset, and the leaf's page to a new host
// page. The VS tables are then those of a, seen through another G stage.
function automatic void map_g_like(input pt_wctx_t b, input pt_wctx_t a, input logic [63:0] va);
  logic  [PPN_W-1:0] table_ppn;
  logic  [     63:0] entry;
  addr_t             gpa;
  table_ppn = a.s_root;
  for (int i = top_of(a.s_mode); i >= 0; i--) begin
    gpa = addr_t'(table_ppn) << 12;
    map_g(b.g_root, b.g_mode, gpa, PPN_W'((gpa + GUEST_TABLE_OFS) >> 12), 0, V | R | W | U | A | D);
    entry     = rd(gpa + GUEST_TABLE_OFS + addr_t'(((va >> (12 + 9 * i)) & 64'h1ff) * 8));
    table_ppn = entry[10+:PPN_W];
  end
  map_g(b.g_root, b.g_mode, addr_t'(table_ppn) << 12, random_ppn(0), 0, V | R | W | U | A | D);
endfunction

// Removes the nested entries of a VMID, so that the next walk can only take
// a VS entry
task automatic drop_nested(inout logic [DSEQ_W-1:0] dseq, input int vmid);
  pt_action_t acts[$];
  acts = '{action(SD_GPA, 1'b1, 1'b0, 0, vmid)};
  dseq++;
  send_purge(dseq, acts, '0);
  wait_done(dseq, 40);
  if (nest_entries(vmid) != 0) fail($sformatf("GPA action left nested entries of VMID %0d", vmid));
endtask

// Several harts walk under one ASID (and one VMID) at the same time, each to
// random pages of the same set
task automatic shared_page_traffic(input pt_wctx_t ctxs[$], input int harts[$],
                                   input logic [63:0] base, input int count);
  for (int k = 0; k < count; k++) begin
    foreach (harts[i]) begin
      pt_walk_req_t r;
      r = make_req(ctxs[i], shared_page(base, $urandom_range(23)) | 64'($urandom_range(4095)),
                   $urandom_range(1) ? ACC_FETCH : ACC_LOAD, 1'b0, MSHR_ID_W'(k));
      queue[harts[i]].push_back(r);
    end
  end
  wait_idle(1_000_000);
endtask

task automatic test_root_tags();
  int unsigned       mark;
  pt_wctx_t          a;
  pt_wctx_t          b;
  pt_wctx_t          c;
  pt_wctx_t          ctxs     [$];
  int                harts    [$];
  logic       [63:0] va;
  pt_action_t        acts     [$];
  logic [DSEQ_W-1:0] dseq;
  pt_fill_t          got;
  int unsigned       prior;
  int unsigned       vs_before;
  int unsigned       nest_before;
  begin_test("walk caches tagged by root", mark);
  do_reset();
  dseq = '0;

  // VS bank, V=0: one ASID over two trees
  a        = single_ctx(MODE_SV48, 16'h4a0);
  b        = a;
  b.s_root = alloc_host(1, 1);
  va       = 64'h0000_5a5a_4000_0000;
  for (int page = 0; page < 3; page++) begin
    map_s(a.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000 * page, random_ppn(0), 0,
          V | R | A, '0);
    map_s(b.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000 * page, random_ppn(0), 0,
          V | R | A, '0);
  end
  other_root_walks("Sv48, one ASID", 0, a, 1, b, va, 4, 1);

  // An ASID action to hart 0 removes the entries of its ASID that hart 1
  // filled as well
  acts = '{action(SD_ASID, 1'b0, 1'b0, 16'h4a0, 0)};
  dseq++;
  send_purge(dseq, acts, NUM_HARTS'(1));
  wait_done(dseq, 40);
  if (vs_entries(0, -1, 16'h4a0) != 0) fail("ASID action to hart 0 left entries of its ASID");
  prior = reads;
  walk_one(1, make_req(b, va + 64'h2000, ACC_LOAD, 1'b0, 4), got);
  expect_leaf("walk of hart 1 after the ASID action", got, PG_4K);
  if (reads - prior != 4) begin
    fail($sformatf("walk of hart 1 after the ASID action read %0d PTEs", reads - prior));
  end

  // VS bank, V=0: one ASID and root on two harts
  a  = single_ctx(MODE_SV48, 16'h4a8);
  va = 64'h0000_3c3c_0000_0000;
  for (int page = 0; page < 2; page++) begin
    map_s(a.s_root, MODE_SV48, 1'b0, '0, MODE_BARE, va + 64'h1000 * page, random_ppn(0), 0,
          V | R | A, '0);
  end
  same_root_walks("Sv48, one ASID and root", 0, a, 1, a, va, 4, 1);

  // Global entries are not hit under other roots, whatever the ASID
  a  = single_ctx(MODE_SV39, 16'h4a1);
  b  = single_ctx(MODE_SV39, 16'h4a2);
  va = 64'h0000_0012_3440_0000;
  for (int page = 0; page < 2; page++) begin
    map_s(a.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va + 64'h1000 * page, random_ppn(0), 0,
          V | R | A | G, G);
    map_s(b.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va + 64'h1000 * page, random_ppn(0), 0,
          V | R | A, '0);
  end
  other_root_walks("Sv39, global tables of hart 2", 2, a, 6, b, va, 3, 1);

  // Global entries are hit under the same root by another ASID
  a      = single_ctx(MODE_SV39, 16'h4a9);
  b      = a;
  b.asid = 16'h4aa;
  va     = 64'h0000_0021_4300_0000;
  for (int page = 0; page < 2; page++) begin
    map_s(a.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, va + 64'h1000 * page, random_ppn(0), 0,
          V | R | A | G, G);
  end
  same_root_walks("Sv39, global tables under one root", 2, a, 6, b, va, 3, 1);

  // Five harts at once, one ASID, a tree each, 24 shared pages
  ctxs.delete();
  harts = '{0, 1, 2, 4, 8};
  foreach (harts[i]) begin
    ctxs.push_back(single_ctx(MODE_SV39, 16'h4a3));
    for (int k = 0; k < 24; k++) begin
      map_s(ctxs[i].s_root, MODE_SV39, 1'b0, '0, MODE_BARE, shared_page(64'h20_0000_0000, k),
            random_ppn(0), 0, V | R | W | X | A | D, '0);
    end
  end
  shared_page_traffic(ctxs, harts, 64'h20_0000_0000, 60);

  // The same five harts over one tree
  a = single_ctx(MODE_SV39, 16'h4ab);
  for (int k = 0; k < 24; k++) begin
    map_s(a.s_root, MODE_SV39, 1'b0, '0, MODE_BARE, shared_page(64'h28_0000_0000, k),
          random_ppn(0), 0, V | R | W | X | A | D, '0);
  end
  ctxs = '{a, a, a, a, a};
  shared_page_traffic(ctxs, harts, 64'h28_0000_0000, 60);

  if (HYP) begin
    // G bank: vsatp Bare, one VMID over two G-stage trees
    a  = two_stage_ctx(MODE_BARE, MODE_SV48, 16'h4a4, 14'h33);
    b  = two_stage_ctx(MODE_BARE, MODE_SV48, 16'h4a4, 14'h33);
    va = 64'h0000_0067_8900_0000;
    for (int page = 0; page < 2; page++) begin
      map_g(a.g_root, MODE_SV48, va + 64'h1000 * page, random_ppn(0), 0, V | R | U | A | D);
      map_g(b.g_root, MODE_SV48, va + 64'h1000 * page, random_ppn(0), 0, V | R | U | A | D);
    end
    other_root_walks("vsatp Bare over Sv48x4, one VMID", 4, a, 12, b, va, 4, 1);

    // G bank: vsatp Bare, one VMID and G-stage root
    a  = two_stage_ctx(MODE_BARE, MODE_SV48, 16'h4ac, 14'h37);
    va = 64'h0000_0045_6700_0000;
    for (int page = 0; page < 2; page++) begin
      map_g(a.g_root, MODE_SV48, va + 64'h1000 * page, random_ppn(0), 0, V | R | U | A | D);
    end
    same_root_walks("vsatp Bare over Sv48x4, one VMID and root", 4, a, 12, a, va, 4, 1);

    // Nested bank, then the VS bank alone: one ASID and VMID, three VS trees
    // over one G stage. The G-stage entries are shared, so only the starts
    // are compared. The banks start empty, so that no victim choice decides
    // which entries are left.
    acts = '{action(SD_ALL, 1'b0, 1'b1, 0, 0)};
    dseq++;
    send_purge(dseq, acts, '0);
    wait_done(dseq, 40);
    a        = two_stage_ctx(MODE_SV39, MODE_SV39, 16'h4a5, 14'h34);
    b        = a;
    b.s_root = alloc_guest(a.g_root, MODE_SV39);
    c        = a;
    c.s_root = alloc_guest(a.g_root, MODE_SV39);
    va       = 64'h0000_0023_4560_0000;
    map_guest_pair(a, va);
    map_guest_pair(b, va);
    map_guest_pair(c, va);
    walk_one(5, make_req(a, va, ACC_LOAD, 1'b1, 0), got);
    expect_leaf("Sv39 over Sv39x4, first VS tree", got, PG_4K);
    vs_before   = vs_look_hits.sum();
    nest_before = nest_look_hits.sum();
    walk_one(7, make_req(b, va, ACC_LOAD, 1'b1, 1), got);
    expect_leaf("Sv39 over Sv39x4, second VS tree", got, PG_4K);
    if (vs_look_hits.sum() != vs_before || nest_look_hits.sum() != nest_before) begin
      fail("walk of another VS tree hit a VS or nested entry at its start");
    end
    drop_nested(dseq, 14'h34);
    walk_one(9, make_req(c, va, ACC_LOAD, 1'b1, 2), got);
    expect_leaf("Sv39 over Sv39x4, third VS tree", got, PG_4K);
    if (vs_look_hits.sum() != vs_before) begin
      fail("walk of a third VS tree hit a VS entry at its start");
    end
    walk_one(7, make_req(b, va + 64'h1000, ACC_LOAD, 1'b1, 3), got);
    expect_leaf("Sv39 over Sv39x4, second VS tree, next page", got, PG_4K);
    walk_one(5, make_req(a, va + 64'h1000, ACC_LOAD, 1'b1, 4), got);
    expect_leaf("Sv39 over Sv39x4, first VS tree, next page", got, PG_4K);
    if (vs_look_hits.sum() != vs_before + 2 || nest_look_hits.sum() != nest_before) begin
      fail($sformatf("walks over two VS trees after the GPA action took %0d VS and %0d nested hits",
                     vs_look_hits.sum() - vs_before, nest_look_hits.sum() - nest_before));
    end

    // Nested bank: one ASID, VMID and both roots
    a  = two_stage_ctx(MODE_SV39, MODE_SV39, 16'h4ad, 14'h38);
    va = 64'h0000_0031_2340_0000;
    map_guest_pair(a, va);
    nest_before = nest_look_hits.sum();
    same_root_walks("Sv39 over Sv39x4, one ASID, VMID and roots", 5, a, 7, a, va, 11, 2);
    if (nest_look_hits.sum() != nest_before + 1) begin
      fail("walk under the same roots missed the nested bank");
    end

    // VS bank alone, V=1: the same roots, with the nested entries removed.
    // The next page reads its VS leaf and one G-stage leaf for the table and
    // for the leaf's page.
    a  = two_stage_ctx(MODE_SV39, MODE_SV39, 16'h4ae, 14'h39);
    va = 64'h0000_0032_5670_0000;
    map_guest_pair(a, va);
    walk_one(5, make_req(a, va, ACC_LOAD, 1'b1, 0), got);
    expect_leaf("Sv39 over Sv39x4, VS bank alone, first walk", got, PG_4K);
    drop_nested(dseq, 14'h39);
    vs_before = vs_look_hits.sum();
    prior     = reads;
    walk_one(7, make_req(a, va + 64'h1000, ACC_LOAD, 1'b1, 1), got);
    expect_leaf("Sv39 over Sv39x4, VS bank alone, second walk", got, PG_4K);
    if (reads - prior != 3 || vs_look_hits.sum() != vs_before + 1) begin
      fail($sformatf("walk under the same roots read %0d PTEs with %0d VS hits, expected 3 and 1",
                     reads - prior, vs_look_hits.sum() - vs_before));
    end

    // One VMID and vsatp root over two G-stage roots. The VS tables are the
    // same pages through either G stage, so only the tags tell them apart.
    a        = two_stage_ctx(MODE_SV39, MODE_SV39, 16'h4af, 14'h3a);
    b        = a;
    b.g_root = alloc_host(4, 4);
    va       = 64'h0000_0033_7890_0000;
    map_guest_pair(a, va);
    map_g_like(b, a, va);
    map_g_like(b, a, va + 64'h1000);
    other_root_walks("Sv39 over two Sv39x4 roots, one VMID and vsatp root", 5, a, 7, b, va, 11, 2);

    // The same with the nested entries removed before the second G stage
    a        = two_stage_ctx(MODE_SV39, MODE_SV39, 16'h4b0, 14'h3b);
    b        = a;
    b.g_root = alloc_host(4, 4);
    va       = 64'h0000_0034_9ab0_0000;
    map_guest_pair(a, va);
    map_g_like(b, a, va);
    walk_one(5, make_req(a, va, ACC_LOAD, 1'b1, 0), got);
    expect_leaf("Sv39 over the first Sv39x4 root", got, PG_4K);
    drop_nested(dseq, 14'h3b);
    vs_before = vs_look_hits.sum();
    prior     = reads;
    walk_one(7, make_req(b, va, ACC_LOAD, 1'b1, 1), got);
    expect_leaf("Sv39 over the second Sv39x4 root", got, PG_4K);
    if (vs_look_hits.sum() != vs_before || reads - prior != 11) begin
      fail($sformatf("walk over the second G-stage root read %0d PTEs with %0d VS hits",
                     reads - prior, vs_look_hits.sum() - vs_before));
    end

    // Five harts at once with vsatp Bare, one VMID, a G-stage tree each
    ctxs.delete();
    foreach (harts[i]) begin
      ctxs.push_back(two_stage_ctx(MODE_BARE, MODE_SV39, 16'h4a6, 14'h35));
      for (int k = 0; k < 24; k++) begin
        map_g(ctxs[i].g_root, MODE_SV39, shared_page(64'h1_0000_0000, k), random_ppn(0), 0,
              V | R | W | X | U | A | D);
      end
    end
    shared_page_traffic(ctxs, harts, 64'h1_0000_0000, 60);

    // Five harts at once, Sv39 over Sv48x4, one ASID and VMID, a tree each
    ctxs.delete();
    foreach (harts[i]) begin
      ctxs.push_back(two_stage_ctx(MODE_SV39, MODE_SV48, 16'h4a7, 14'h36));
      for (int k = 0; k < 24; k++) begin
        void'(map_guest(ctxs[i], shared_page(64'h30_0000_0000, k), 0, V | R | W | X | A | D, 0,
                        V | R | W | X | U | A | D));
      end
    end
    shared_page_traffic(ctxs, harts, 64'h30_0000_0000, 60);

    // The same five harts over one pair of trees
    a = two_stage_ctx(MODE_SV39, MODE_SV48, 16'h4b1, 14'h3c);
    for (int k = 0; k < 24; k++) begin
      void'(map_guest(a, shared_page(64'h38_0000_0000, k), 0, V | R | W | X | A | D, 0,
                      V | R | W | X | U | A | D));
    end
    ctxs = '{a, a, a, a, a};
    shared_page_traffic(ctxs, harts, 64'h38_0000_0000, 60);
  end
  end_test("walk caches tagged by root", mark);
endtask

// ===========================================================================
// Sequence
// ===========================================================================
initial begin
  cycle                 = 0;
  errors                = 0;
  passed                = 0;
  failed                = 0;
  lat_min               = 5;
  lat_max               = 60;
  mem_ready_pct         = 80;
  rsp_take_pct         = 80;
  reads                 = 0;
  atomics               = 0;
  root_checks           = 0;
  root_bits             = 0;
  victim_checks         = 0;
  victim_choices        = 0;
  answered              = 0;
  retries               = 0;
  check_ref             = 1'b1;
  part_cfg              = '0;
  part_cfg.vs_default   = '1;
  part_cfg.g_default    = '1;
  part_cfg.nest_default = '1;
  for (int h = 0; h < NUM_HARTS; h++) begin
    walk_req[h]     = '0;
    rsp_hold[h]     = 0;
    stale_ok[h]     = 0;
    stale_events[h] = 0;
    slot_takes[h]   = 0;
  end
  burst_mode     = 0;
  walk_epoch     = '0;
  bus_walk_valid = '0;
  bus_walk_req   = '0;
  csr_forced     = '0;
  csr_force      = '0;
  mem_reset();
  do_reset();

  test_reset();
  test_sizes();
  test_single_faults();
  test_ad_update();
  test_in_flight();
  test_random_single(MODE_SV39, 300);
  test_random_single(MODE_SV48, 300);
  test_random_single(MODE_SV57, 300);
  test_purge_caches();
  test_purge_walks();
  test_purge_random();
  test_context_change();
  test_context_reuse_hits();
  test_join();
  test_skid_throughput();
  test_stale_epoch();
  test_credits();
  test_skid_purge();
  test_root_tags();
  if (HYP) begin
    test_two_stage_faults();
    test_budget();
    test_partitions();
    test_purge_scopes();
    test_purge_addr();
    test_random_two_stage(600);
    test_mode_pairs();
    test_level_faults();
    test_cold_walk();
    test_sv57x4_bare();
    test_huge_leaves();
    test_cache_levels();
    test_cache_modes();
  end
  test_root_race();

  foreach (kinds[k]) begin
    $display("results checked against the reference: %0d %s", kinds[k], k);
  end
  $display("%0d walks answered, %0d PTE reads, %0d AtomicCompares", answered, reads, atomics);
  $display("%0d walk-cache hits checked against the roots of their fill", root_checks);
  $display("%0d walk-cache root bits checked against the tags", root_bits);
  $display("%0d walk-cache victims checked, %0d of them with the level rule choosing", victim_checks,
           victim_choices);
  $display("%0d passed, %0d failed", passed, failed);
  if (failed != 0) begin
    $fatal(1, "%0d walker tests failed", failed);
  end
  $finish;
end
