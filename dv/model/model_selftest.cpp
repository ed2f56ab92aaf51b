// =============================================================================
// model_selftest.cpp : known answers for the reference model
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <map>
#include <random>
#include <string>

#include "pt_builder.h"
#include "pt_model.h"
#include "pt_shadow.h"
#include "sparse_mem.h"

using namespace model;

namespace {

int passed = 0;
int failed = 0;

void expect_true(bool condition, const std::string& name, const std::string& detail = "") {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

XlateReq request(uint64_t va, Access access, bool user = false, bool virt = false, bool hlvx = false) {
  XlateReq req;
  req.vaddr = va;
  req.access = access;
  req.priv_u = user;
  req.virt = virt;
  req.hlvx = hlvx;
  return req;
}

void expect_pa(const PtModel& model, const HartCtx& ctx, const XlateReq& req, uint64_t pa,
               const std::string& name) {
  const WalkResult walk = model.walk(ctx, req);
  expect_true(!walk.rsp.fault && walk.rsp.paddr == pa, name,
              "got " + to_string(walk.rsp) + " want pa " + std::to_string(pa));
}

void expect_fault(const PtModel& model, const HartCtx& ctx, const XlateReq& req, uint8_t cause,
                  uint64_t tval2, bool implicit, const std::string& name) {
  const WalkResult walk = model.walk(ctx, req);
  XlateRsp want;
  want.fault = true;
  want.cause = cause;
  want.tval = req.vaddr;
  want.tval2 = tval2;
  want.implicit = implicit;
  expect_true(same_answer(walk.rsp, want), name, "got " + to_string(walk.rsp) + " want " + to_string(want));
}

XlateRsp pa_rsp(uint64_t pa) {
  XlateRsp rsp;
  rsp.paddr = pa;
  return rsp;
}

// Status vector and record as the block would write them
void complete(PtModel& model, int id, const std::array<uint8_t, SD_TARGETS>& status, bool malformed,
              bool payload_error, uint8_t vector[32], uint8_t record[16]) {
  unsigned counts[4] = {0, 0, 0, 0};
  for (unsigned i = 0; i < 32; ++i) {
    vector[i] = 0;
  }
  for (unsigned t = 0; t < SD_TARGETS; ++t) {
    vector[t / 4] = static_cast<uint8_t>(vector[t / 4] | status[t] << (2 * (t % 4)));
    ++counts[status[t]];
  }
  const uint64_t low = model.sequence(id) | uint64_t{1} << 16 | uint64_t{malformed} << 17 |
                       uint64_t{payload_error} << 18 | uint64_t{counts[1]} << 32 | uint64_t{counts[2]} << 40 |
                       uint64_t{counts[3]} << 48;
  for (unsigned i = 0; i < 16; ++i) {
    record[i] = i < 8 ? static_cast<uint8_t>(low >> (8 * i)) : 0;
  }
}

// =============================================================================
// Single stage
// =============================================================================

void single_stage() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);

  const int space = builder.new_space(Mode::Sv39);
  HartCtx ctx;
  ctx.satp = builder.satp(space, 5);

  builder.map(space, 0x4000'1000, 0x9000'5000, 0, PTE_LEAF_RW);
  builder.map(space, 0x4000'2000, 0x9000'6000, 0, PTE_V | PTE_R | PTE_A);
  builder.map(space, 0x4000'3000, 0x9000'7000, 0, PTE_V | PTE_X | PTE_A | PTE_D);
  builder.map(space, 0x4000'4000, 0x9000'8000, 0, PTE_LEAF_RWX | PTE_U);
  builder.map(space, 0x4020'0000, 0xA000'0000, 1, PTE_LEAF_RW);
  builder.map(space, 0x4060'0000, 0xA010'0000, 1, PTE_LEAF_RW);
  builder.map(space, 0xFFFF'FFC0'0000'0000, 0xB000'0000, 0, PTE_LEAF_RW);

  expect_pa(model, ctx, request(0x4000'1123, Access::Load), 0x9000'5123, "sv39 4k load");
  expect_pa(model, ctx, request(0x4000'1ff8, Access::Store), 0x9000'5ff8, "sv39 4k store");
  expect_fault(model, ctx, request(0x4000'1000, Access::Fetch), EXC_INST_PAGE, 0, false, "fetch without X");
  expect_fault(model, ctx, request(0x4000'2000, Access::Store), EXC_STORE_PAGE, 0, false, "store without W");
  expect_fault(model, ctx, request(0x4000'3000, Access::Load), EXC_LOAD_PAGE, 0, false, "load X-only, no MXR");
  HartCtx mxr = ctx;
  mxr.mxr = true;
  expect_pa(model, mxr, request(0x4000'3010, Access::Load), 0x9000'7010, "load X-only with MXR");
  expect_pa(model, ctx, request(0x4000'3010, Access::Fetch), 0x9000'7010, "fetch X-only");

  // U and SUM
  expect_fault(model, ctx, request(0x4000'4000, Access::Load), EXC_LOAD_PAGE, 0, false, "S load of U page");
  HartCtx sum = ctx;
  sum.sum = true;
  expect_pa(model, sum, request(0x4000'4008, Access::Store), 0x9000'8008, "S store of U page with SUM");
  expect_fault(model, sum, request(0x4000'4000, Access::Fetch), EXC_INST_PAGE, 0, false, "S fetch of U page");
  expect_pa(model, ctx, request(0x4000'4000, Access::Fetch, true), 0x9000'8000, "U fetch of U page");
  expect_fault(model, ctx, request(0x4000'1000, Access::Load, true), EXC_LOAD_PAGE, 0, false, "U load of S page");

  // Superpages and sign extension
  expect_pa(model, ctx, request(0x4021'2345, Access::Load), 0xA001'2345, "2 MiB leaf");
  expect_fault(model, ctx, request(0x4060'0000, Access::Load), EXC_LOAD_PAGE, 0, false, "misaligned 2 MiB leaf");
  expect_fault(model, ctx, request(0x0000'0040'0000'1000, Access::Load), EXC_LOAD_PAGE, 0, false,
               "VA not sign extended");
  expect_fault(model, ctx, request(0xFFFF'FF80'0000'0000, Access::Store), EXC_STORE_PAGE, 0, false,
               "high VA not sign extended");
  expect_pa(model, ctx, request(0xFFFF'FFC0'0000'0abc, Access::Load), 0xB000'0abc, "high canonical VA");

  // Bad encodings
  builder.map(space, 0x5000'0000, 0x9100'0000, 0, PTE_LEAF_RW & ~PTE_V);
  builder.map(space, 0x5000'1000, 0x9100'1000, 0, PTE_V | PTE_W | PTE_A | PTE_D);
  builder.map(space, 0x5000'2000, 0x9100'2000, 0, PTE_LEAF_RW | uint64_t{1} << 60);
  builder.set_pte(space, 0x5000'3000, 0, pte_make(0x9100'3000, PTE_V));
  expect_fault(model, ctx, request(0x5000'0000, Access::Load), EXC_LOAD_PAGE, 0, false, "V clear");
  expect_fault(model, ctx, request(0x5000'1000, Access::Load), EXC_LOAD_PAGE, 0, false, "W without R");
  expect_fault(model, ctx, request(0x5000'2000, Access::Load), EXC_LOAD_PAGE, 0, false, "reserved bit");
  expect_fault(model, ctx, request(0x5000'3000, Access::Fetch), EXC_INST_PAGE, 0, false, "pointer at level 0");
  const uint64_t pointer = builder.read_pte(space, 0x5000'0000, 1);
  builder.set_pte(space, 0x5000'0000, 1, pointer | PTE_A);
  expect_fault(model, ctx, request(0x5000'0000 + 0x1000, Access::Load), EXC_LOAD_PAGE, 0, false,
               "non-leaf with A");
  builder.set_pte(space, 0x5000'0000, 1, pointer);

  // A and D
  builder.map(space, 0x6000'0000, 0x9200'0000, 0, PTE_V | PTE_R | PTE_W);
  builder.map(space, 0x6000'1000, 0x9200'1000, 0, PTE_V | PTE_R | PTE_W | PTE_A);
  expect_fault(model, ctx, request(0x6000'0000, Access::Load), EXC_LOAD_PAGE, 0, false, "A clear without ADUE");
  expect_fault(model, ctx, request(0x6000'1000, Access::Store), EXC_STORE_PAGE, 0, false, "D clear without ADUE");
  expect_pa(model, ctx, request(0x6000'1000, Access::Load), 0x9200'1000, "D clear load");
  HartCtx adue = ctx;
  adue.adue = true;
  const WalkResult update = model.walk(adue, request(0x6000'0008, Access::Store));
  const uint64_t leaf = builder.pte_addr(space, 0x6000'0000, 0);
  expect_true(!update.rsp.fault && update.updates.size() == 1 && update.updates[0].addr == leaf &&
                  update.updates[0].swap == (update.updates[0].compare | PTE_A | PTE_D),
              "ADUE store sets A and D");
  expect_true(mem.read64(leaf) == update.updates[0].compare, "walk leaves memory alone");
  expect_true(!model.check_updates(update.updates).ok, "update not yet made");
  mem.atomic_compare(leaf, update.updates[0].compare, update.updates[0].swap);
  expect_true(model.check_updates(update.updates).ok, "update made");
  builder.map(space, 0x6000'2000, 0x9200'2000, 0, PTE_V | PTE_R | PTE_W);
  mem.add_error_range(builder.pte_addr(space, 0x6000'2000, 0), 8, false, true);
  expect_fault(model, adue, request(0x6000'2000, Access::Store), EXC_STORE_ACCESS, 0, false,
               "AtomicCompare error");
  expect_fault(model, ctx, request(0x6000'2000, Access::Store), EXC_STORE_PAGE, 0, false,
               "no AtomicCompare without ADUE");
  mem.clear_error_ranges();

  // Access faults
  builder.map(space, 0x7000'0000, 0x9300'0000, 0, PTE_LEAF_RWX);
  mem.add_error_range(builder.pte_addr(space, 0x7000'0000, 0) & ~uint64_t{0xFFF}, 0x1000);
  expect_fault(model, ctx, request(0x7000'0000, Access::Fetch), EXC_INST_ACCESS, 0, false, "fetch access fault");
  expect_fault(model, ctx, request(0x7000'0000, Access::Load), EXC_LOAD_ACCESS, 0, false, "load access fault");
  expect_fault(model, ctx, request(0x7000'0000, Access::Store), EXC_STORE_ACCESS, 0, false, "store access fault");
  mem.clear_error_ranges();

  // Bare and unsupported modes
  HartCtx bare;
  expect_pa(model, bare, request(0xFF12'3456'789A'BCDE, Access::Load), 0x12'3456'789A'BCDE, "satp Bare");
  HartCtx sv57 = ctx;
  sv57.satp = (ctx.satp & ~(uint64_t{0xF} << 60)) | uint64_t{10} << 60;
  expect_pa(model, sv57, request(0x4000'1000, Access::Load), 0x4000'1000, "Sv57 is Bare in HYP");

  // Sv48
  const int sv48 = builder.new_space(Mode::Sv48);
  HartCtx ctx48;
  ctx48.satp = builder.satp(sv48, 7);
  builder.map(sv48, 0x7F'8000'1000, 0x9400'0000, 0, PTE_LEAF_RW);
  builder.map(sv48, 0x40'0000'0000, 0x80'0000'0000, 2, PTE_LEAF_RW);
  expect_pa(model, ctx48, request(0x7F'8000'1010, Access::Load), 0x9400'0010, "sv48 4k");
  expect_pa(model, ctx48, request(0x40'1234'5678, Access::Load), 0x80'1234'5678, "sv48 1 GiB");
  expect_fault(model, ctx48, request(0x8000'0000'0000, Access::Load), EXC_LOAD_PAGE, 0, false,
               "sv48 sign extension");
}

// =============================================================================
// Native build
// =============================================================================

void native_build() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Native, 4, 0);

  const int space = builder.new_space(Mode::Sv57);
  HartCtx ctx;
  ctx.satp = builder.satp(space, 1);
  ctx.vsatp = 0x8000'0000'0000'0000;
  builder.map(space, 0x00FF'0000'0000'1000, 0x9000'0000, 0, PTE_LEAF_RW);
  builder.map(space, 0x0001'0000'0000'0000, 0x1'0000'0000'0000, 4, PTE_LEAF_RW);
  expect_pa(model, ctx, request(0x00FF'0000'0000'1008, Access::Load), 0x9000'0008, "sv57 4k");
  expect_pa(model, ctx, request(0x00FF'0000'0000'1008, Access::Load, false, true), 0x9000'0008,
            "native V=1 as V=0");
  expect_pa(model, ctx, request(0x0001'0000'0000'4000, Access::Load), 0x1'0000'0000'4000, "sv57 256 TiB leaf");
  expect_fault(model, ctx, request(0x0100'0000'0000'0000, Access::Load), EXC_LOAD_PAGE, 0, false,
               "sv57 sign extension");

  Action gpa;
  gpa.kind = static_cast<uint8_t>(SdKind::Gpa);
  gpa.pages = 1;
  expect_true(action_malformed(gpa, Build::Native) && !action_malformed(gpa, Build::Hyp), "native GPA malformed");
}

// =============================================================================
// Two stage
// =============================================================================

void two_stage() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);

  const int g_space = builder.new_space(Mode::Sv39x4);
  const int vs_space = builder.new_space(Mode::Sv39, g_space, 0x1'0000'0000);
  HartCtx ctx;
  ctx.vsatp = builder.satp(vs_space, 3);
  ctx.hgatp = builder.hgatp(g_space, 9);

  const uint64_t guest_rw = PTE_LEAF_RW | PTE_U;
  builder.map(vs_space, 0x1000, 0x20'0000, 0, PTE_LEAF_RWX);
  builder.map(g_space, 0x20'0000, 0xA000'0000, 0, guest_rw);
  builder.map(vs_space, 0x2000, 0x20'1000, 0, PTE_LEAF_RWX);
  builder.map(g_space, 0x20'1000, 0xA000'1000, 0, PTE_V | PTE_R | PTE_U | PTE_A);
  builder.map(vs_space, 0x3000, 0x30'0000, 0, PTE_LEAF_RW);
  builder.map(vs_space, 0x4000, 0x20'3000, 0, PTE_V | PTE_X | PTE_A | PTE_D);
  builder.map(g_space, 0x20'3000, 0xA000'3000, 0, PTE_V | PTE_X | PTE_U | PTE_A | PTE_D);
  builder.map(vs_space, 0x5000, 0x20'4000, 0, PTE_LEAF_RWX);
  builder.map(g_space, 0x20'4000, 0xA000'4000, 0, PTE_LEAF_RWX);

  expect_pa(model, ctx, request(0x1234, Access::Load, false, true), 0xA000'0234, "two-stage load");
  expect_pa(model, ctx, request(0x1234, Access::Store, false, true), 0xA000'0234, "two-stage store");
  expect_fault(model, ctx, request(0x1234, Access::Fetch, false, true), EXC_INST_GUEST, 0x20'0234 >> 2, false,
               "G-stage fetch without X");
  expect_fault(model, ctx, request(0x2010, Access::Store, false, true), EXC_STORE_GUEST, 0x20'1010 >> 2, false,
               "G-stage store without W");
  expect_fault(model, ctx, request(0x3008, Access::Load, false, true), EXC_LOAD_GUEST, 0x30'0008 >> 2, false,
               "G-stage leaf missing");
  expect_fault(model, ctx, request(0x5008, Access::Load, false, true), EXC_LOAD_GUEST, 0x20'4008 >> 2, false,
               "G-stage leaf without U");

  // HLVX needs X in both stages
  expect_pa(model, ctx, request(0x4010, Access::Load, false, true, true), 0xA000'3010, "HLVX of X-only page");
  expect_fault(model, ctx, request(0x4010, Access::Load, false, true), EXC_LOAD_PAGE, 0, false,
               "load of X-only page");
  expect_fault(model, ctx, request(0x3010, Access::Load, false, true, true), EXC_LOAD_PAGE, 0, false,
               "HLVX of RW page");

  // Implicit fault: the VS root table page loses its G-stage mapping
  const uint64_t root_gpa = builder.root(vs_space);
  const uint64_t saved = builder.read_pte(g_space, root_gpa, 0);
  builder.unmap(g_space, root_gpa, 0);
  expect_fault(model, ctx, request(0x1234, Access::Store, false, true), EXC_STORE_GUEST, root_gpa >> 2, true,
               "implicit fault on VS root");
  builder.set_pte(g_space, root_gpa, 0, saved);

  // VS-stage A update through a read-only G-stage table page
  const uint64_t leaf_gpa = builder.pte_guest_addr(vs_space, 0x6000, 0);
  builder.map(vs_space, 0x6000, 0x20'0000, 0, PTE_V | PTE_R | PTE_W);
  const uint64_t table_gpa = leaf_gpa & ~uint64_t{0xFFF};
  const uint64_t table_pte = builder.read_pte(g_space, table_gpa, 0);
  builder.set_pte(g_space, table_gpa, 0, table_pte & ~PTE_W);
  HartCtx hadue = ctx;
  hadue.hadue = true;
  expect_fault(model, hadue, request(0x6000, Access::Load, false, true), EXC_LOAD_GUEST,
               builder.pte_guest_addr(vs_space, 0x6000, 0) >> 2, true, "VS A update is a guest store");
  expect_fault(model, ctx, request(0x6000, Access::Load, false, true), EXC_LOAD_PAGE, 0, false,
               "VS A clear without hADUE");
  builder.set_pte(g_space, table_gpa, 0, table_pte);
  const WalkResult set_a = model.walk(hadue, request(0x6000, Access::Load, false, true));
  expect_true(!set_a.rsp.fault && set_a.updates.size() == 1, "VS A update");

  // Error on a G-stage PTE read
  mem.add_error_range(builder.pte_addr(g_space, 0x20'0000, 0), 8);
  expect_fault(model, ctx, request(0x1234, Access::Load, false, true), EXC_LOAD_ACCESS, 0, false,
               "G-stage PTE read error");
  mem.clear_error_ranges();

  // Longest walk
  const int g48 = builder.new_space(Mode::Sv48x4);
  const int vs48 = builder.new_space(Mode::Sv48, g48, 0x2'0000'0000);
  HartCtx ctx48;
  ctx48.vsatp = builder.satp(vs48, 3);
  ctx48.hgatp = builder.hgatp(g48, 10);
  builder.map(vs48, 0x1000, 0x5000'0000, 0, PTE_LEAF_RW);
  builder.map(g48, 0x5000'0000, 0x9000'0000, 0, PTE_LEAF_RW | PTE_U);
  const WalkResult longest = model.walk(ctx48, request(0x1010, Access::Load, false, true));
  expect_true(!longest.rsp.fault && longest.rsp.paddr == 0x9000'0010 && longest.steps.size() == 24,
              "Sv48 over Sv48x4 reads 24 PTEs", std::to_string(longest.steps.size()));

  // GPA width and Bare stages
  HartCtx vs_bare = ctx;
  vs_bare.vsatp = 0;
  expect_fault(model, vs_bare, request(uint64_t{1} << 41, Access::Load, false, true), EXC_LOAD_GUEST,
               (uint64_t{1} << 41) >> 2, false, "GPA above bit 40");
  expect_pa(model, vs_bare, request(0x20'0010, Access::Load, false, true), 0xA000'0010, "VS Bare over Sv39x4");
  HartCtx both_bare = vs_bare;
  both_bare.hgatp = 0;
  expect_pa(model, both_bare, request(0xFFFF'0000'1234'5678, Access::Load, false, true), 0xFF'0000'1234'5678,
            "both stages Bare");
  const size_t reads = model.walk(ctx, request(0x1234, Access::Load, false, true)).steps.size();
  expect_true(reads == 15, "Sv39 over Sv39x4 reads 15 PTEs", std::to_string(reads));
}

// =============================================================================
// Scoreboard and shootdown
// =============================================================================

void scoreboard() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);

  const int space = builder.new_space(Mode::Sv39);
  HartCtx ctx;
  ctx.satp = builder.satp(space, 5);
  builder.map(space, 0x4000'0000, 0x9000'0000, 0, PTE_LEAF_RW);
  builder.map(space, 0x4020'0000, 0xA000'0000, 1, PTE_LEAF_RW);
  builder.map(space, 0x4100'0000, 0x9100'0000, 0, PTE_LEAF_RW | PTE_G);
  builder.take_journal();

  const XlateReq load = request(0x4000'0010, Access::Load);
  expect_true(model.check_response(0, ctx, load, pa_rsp(0x9000'0010)).ok, "current translation");
  expect_true(!model.check_response(0, ctx, load, pa_rsp(0x9000'1010)).ok, "wrong translation");

  // Remap, then an ADDR shootdown of hart 0
  builder.map(space, 0x4000'0000, 0x9000'8000, 0, PTE_LEAF_RW);
  model.note_table_change(builder);
  expect_true(model.check_response(0, ctx, load, pa_rsp(0x9000'0010)).ok, "old translation before shootdown");
  expect_true(model.check_response(0, ctx, load, pa_rsp(0x9000'8010)).ok, "new translation");

  SdRequest addr;
  set_target(addr.targets, 0);
  Action action;
  action.kind = static_cast<uint8_t>(SdKind::Addr);
  action.pages = 1;
  action.address = 0x4000'0000;
  addr.actions.push_back(action);
  const int first = model.note_doorbell(addr);
  expect_true(model.sequence(first) == 1, "first sequence number is 1");
  std::array<uint8_t, SD_TARGETS> status{};
  status[0] = ST_DONE;
  uint8_t vector[32];
  uint8_t record[16];
  complete(model, first, status, false, false, vector, record);
  const CheckResult done = model.note_completion(first, vector, record);
  expect_true(done.ok, "completion record", done.message);
  expect_true(!model.check_response(0, ctx, load, pa_rsp(0x9000'0010)).ok, "old translation after shootdown");
  expect_true(model.check_response(1, ctx, load, pa_rsp(0x9000'0010)).ok, "untargeted hart keeps old");
  expect_true(!model.note_completion(first, vector, record).ok, "second completion refused");

  // A new mapping: the old fault only from a walk in flight
  const XlateReq fresh = request(0x4500'0000, Access::Load);
  XlateRsp old_fault;
  old_fault.fault = true;
  old_fault.cause = EXC_LOAD_PAGE;
  old_fault.tval = fresh.vaddr;
  builder.map(space, 0x4500'0000, 0x9500'0000, 0, PTE_LEAF_RW);
  model.note_table_change(builder);
  expect_true(model.check_response(0, ctx, fresh, old_fault).ok, "old fault with walks in flight");
  builder.map(space, 0x4500'0000, 0x9600'0000, 0, PTE_LEAF_RW & ~PTE_V);
  model.note_table_change(builder);
  builder.map(space, 0x4500'0000, 0x9500'0000, 0, PTE_LEAF_RW);
  model.note_table_change(builder, true);
  expect_true(model.check_response(0, ctx, fresh, pa_rsp(0x9500'0000)).ok, "new mapping");
  expect_true(model.check_response(0, ctx, fresh, old_fault).ok, "fault of an older generation");
  builder.map(space, 0x4600'0000, 0x9500'0000, 0, PTE_LEAF_RW);
  model.note_table_change(builder, true);
  old_fault.tval = 0x4600'0000;
  expect_true(!model.check_response(0, ctx, request(0x4600'0000, Access::Load), old_fault).ok,
              "no old fault once walks were idle");

  // 4 KiB purge inside a 2 MiB leaf removes the whole leaf
  const XlateReq big = request(0x4030'0000, Access::Load);
  builder.map(space, 0x4020'0000, 0xA020'0000, 1, PTE_LEAF_RW);
  model.note_table_change(builder);
  SdRequest inside = addr;
  inside.actions[0].address = 0x4021'0000;
  const int second = model.note_doorbell(inside);
  complete(model, second, status, false, false, vector, record);
  model.note_completion(second, vector, record);
  expect_true(!model.check_response(0, ctx, big, pa_rsp(0xA010'0000)).ok, "4 KiB purge covers 2 MiB leaf");

  // ASID purge keeps global mappings
  const XlateReq global = request(0x4100'0000, Access::Load);
  builder.map(space, 0x4100'0000, 0x9200'0000, 0, PTE_LEAF_RW | PTE_G);
  model.note_table_change(builder);
  SdRequest asid;
  set_target(asid.targets, 0);
  Action by_asid;
  by_asid.kind = static_cast<uint8_t>(SdKind::Asid);
  by_asid.asid = 5;
  asid.actions.push_back(by_asid);
  const int third = model.note_doorbell(asid);
  complete(model, third, status, false, false, vector, record);
  model.note_completion(third, vector, record);
  expect_true(model.check_response(0, ctx, global, pa_rsp(0x9100'0000)).ok, "global survives ASID purge");

  // A non-leaf change needs more than an ADDR action
  const XlateReq moved = request(0x4000'0020, Access::Load);
  const uint64_t pointer = builder.read_pte(space, 0x4000'0000, 1);
  const uint64_t copy = builder.alloc_pages(1);
  for (uint64_t i = 0; i < 4096; i += 8) {
    mem.write64(copy + i, mem.read64(pte_phys(pointer) + i));
  }
  builder.write_pte_at(copy, pte_make(0x9300'0000, PTE_LEAF_RW));
  builder.take_journal();
  builder.set_pte(space, 0x4000'0000, 1, pte_make(copy, PTE_V));
  model.note_table_change(builder);
  expect_true(model.check_response(0, ctx, moved, pa_rsp(0x9300'0020)).ok, "new table");
  expect_true(model.check_response(0, ctx, moved, pa_rsp(0x9000'8020)).ok, "old table");
  inside.actions[0].address = 0x4000'0000;
  const int fourth = model.note_doorbell(inside);
  complete(model, fourth, status, false, false, vector, record);
  model.note_completion(fourth, vector, record);
  expect_true(model.check_response(0, ctx, moved, pa_rsp(0x9000'8020)).ok, "ADDR keeps the walk cache");
  const int fifth = model.note_doorbell(asid);
  complete(model, fifth, status, false, false, vector, record);
  model.note_completion(fifth, vector, record);
  expect_true(!model.check_response(0, ctx, moved, pa_rsp(0x9000'8020)).ok, "ASID clears the walk cache");

  // Status vector with an offline target and a remote one
  model.note_online(0xD);
  SdRequest spread;
  set_target(spread.targets, 0);
  set_target(spread.targets, 1);
  set_target(spread.targets, 16 + 3);
  spread.actions.push_back(action);
  const int sixth = model.note_doorbell(spread);
  const SdExpect want = model.expect(sixth);
  expect_true(want.allowed[0] == 1u << ST_DONE && want.allowed[1] == 1u << ST_SKIPPED &&
                  want.allowed[19] == 1u << ST_TIMEOUT && want.allowed[2] == 1u << ST_NONE,
              "expected statuses");
  std::array<uint8_t, SD_TARGETS> mixed{};
  mixed[0] = ST_DONE;
  mixed[1] = ST_SKIPPED;
  mixed[19] = ST_TIMEOUT;
  complete(model, sixth, mixed, false, false, vector, record);
  record[4] = 2;
  expect_true(!model.note_completion(sixth, vector, record).ok, "wrong done count refused");

  // Refusals and action format
  SdRequest outside;
  set_target(outside.targets, 6);
  outside.actions.push_back(action);
  expect_true(doorbell_refusal(outside, 4, 0, 0) == 3, "target above NUM_HARTS refused");
  expect_true(doorbell_refusal(SdRequest{}, 4, 0, 0) == 2, "empty payload refused");
  expect_true(doorbell_refusal(outside, 4, 0, 32) == 3 && doorbell_refusal(SdRequest{}, 4, 0, 32) == 2,
              "refusal order");
  outside.targets = TargetMask{};
  set_target(outside.targets, 3);
  expect_true(doorbell_refusal(outside, 4, 0, 32) == 1 && doorbell_refusal(outside, 4, 0, 31) == 0,
              "slots in use");
  Action round;
  round.kind = 2;
  round.scope_vs = true;
  round.every = true;
  round.pages = 512;
  round.asid = 0xBEEF;
  round.vmid = 0x3ABC;
  round.address = 0xFFFF'FFC0'1234'5000;
  uint8_t bytes[16];
  encode_action(round, bytes);
  const Action back = decode_action(bytes);
  expect_true(bytes[0] == 0x2A && bytes[2] == 0x00 && bytes[3] == 0x02 && back.vmid == round.vmid &&
                  back.asid == round.asid && back.address == round.address && back.pages == 512,
              "action encoding");
  round.pages = 513;
  expect_true(action_malformed(round, Build::Hyp), "513 pages malformed");
  round.kind = 5;
  expect_true(executed_action(round, Build::Hyp).every, "malformed executes as ALL");
}

// =============================================================================
// Two-stage coverage, offline harts and random tables
// =============================================================================

void shoot(PtModel& model, unsigned targets, const Action& action) {
  SdRequest sd;
  std::array<uint8_t, SD_TARGETS> status{};
  for (unsigned hart = 0; hart < model.num_harts(); ++hart) {
    if (targets >> hart & 1) {
      set_target(sd.targets, hart);
      status[hart] = (model.online() >> hart & 1) ? ST_DONE : ST_SKIPPED;
    }
  }
  sd.actions.push_back(action);
  const int id = model.note_doorbell(sd);
  uint8_t vector[32];
  uint8_t record[16];
  complete(model, id, status, false, false, vector, record);
  const CheckResult result = model.note_completion(id, vector, record);
  if (!result.ok) {
    expect_true(false, "completion accepted", result.message);
  }
}

Action make_action(SdKind kind, bool scope_vs, uint16_t vmid, uint64_t address, uint16_t pages) {
  Action action;
  action.kind = static_cast<uint8_t>(kind);
  action.scope_vs = scope_vs;
  action.vmid = vmid;
  action.address = address;
  action.pages = pages;
  return action;
}

void guest_coverage() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);

  const int g_space = builder.new_space(Mode::Sv39x4);
  const int vs_space = builder.new_space(Mode::Sv39, g_space, 0x1'0000'0000);
  HartCtx ctx;
  ctx.vsatp = builder.satp(vs_space, 3);
  ctx.hgatp = builder.hgatp(g_space, 9);
  builder.map(vs_space, 0x1000, 0x20'0000, 0, PTE_LEAF_RWX);
  builder.map(g_space, 0x20'0000, 0xA000'0000, 0, PTE_LEAF_RW | PTE_U);
  builder.take_journal();
  const XlateReq load = request(0x1234, Access::Load, false, true);

  // G-stage leaf change: a GPA action of another VMID leaves it, of the VMID removes it
  builder.map(g_space, 0x20'0000, 0xA100'0000, 0, PTE_LEAF_RW | PTE_U);
  model.note_table_change(builder);
  expect_true(model.check_response(0, ctx, load, pa_rsp(0xA000'0234)).ok, "old G-stage leaf");
  shoot(model, 0x1, make_action(SdKind::Gpa, false, 8, 0x20'0000, 1));
  expect_true(model.check_response(0, ctx, load, pa_rsp(0xA000'0234)).ok, "GPA of another VMID");
  shoot(model, 0x1, make_action(SdKind::Gpa, false, 9, 0x20'0000, 1));
  expect_true(!model.check_response(0, ctx, load, pa_rsp(0xA000'0234)).ok, "GPA of the VMID");
  expect_true(model.check_response(1, ctx, load, pa_rsp(0xA000'0234)).ok, "GPA leaves other harts");

  // The G-stage leaf of a VS table moves to a copy with another leaf
  const uint64_t table_gpa = builder.pte_guest_addr(vs_space, 0x1000, 0) & ~uint64_t{0xFFF};
  const uint64_t table_pa = builder.pte_addr(vs_space, 0x1000, 0) & ~uint64_t{0xFFF};
  const uint64_t copy = builder.alloc_pages(1);
  for (uint64_t i = 0; i < 4096; i += 8) {
    mem.write64(copy + i, mem.read64(table_pa + i));
  }
  mem.write64(copy + 8, pte_make(0x30'0000, PTE_LEAF_RWX));
  builder.map(g_space, 0x30'0000, 0xA200'0000, 0, PTE_LEAF_RW | PTE_U);
  builder.take_journal();
  builder.map(g_space, table_gpa, copy, 0, PTE_LEAF_RW | PTE_U);
  model.note_table_change(builder);
  expect_true(model.check_response(0, ctx, load, pa_rsp(0xA200'0234)).ok, "new VS table");
  expect_true(model.check_response(0, ctx, load, pa_rsp(0xA100'0234)).ok, "old VS table");
  shoot(model, 0x1, make_action(SdKind::Addr, true, 9, 0x1000, 1));
  expect_true(model.check_response(0, ctx, load, pa_rsp(0xA100'0234)).ok, "ADDR keeps nested entries");
  shoot(model, 0x1, make_action(SdKind::Gpa, false, 8, table_gpa, 1));
  shoot(model, 0x1, make_action(SdKind::Gpa, false, 9, 0x7000'0000, 1));
  expect_true(model.check_response(0, ctx, load, pa_rsp(0xA100'0234)).ok, "TLB refilled before the GPA");
  shoot(model, 0x1, make_action(SdKind::Addr, true, 9, 0x1000, 1));
  expect_true(!model.check_response(0, ctx, load, pa_rsp(0xA100'0234)).ok, "GPA of the VMID, then ADDR");

  // VMID action covers G-stage pointers
  const uint64_t g_pointer = builder.read_pte(g_space, 0x20'0000, 1);
  const uint64_t g_copy = builder.alloc_pages(1);
  for (uint64_t i = 0; i < 4096; i += 8) {
    mem.write64(g_copy + i, mem.read64(pte_phys(g_pointer) + i));
  }
  mem.write64(g_copy + 8 * ((0x30'0000 >> 12) & 0x1FF), pte_make(0xA300'0000, PTE_LEAF_RW | PTE_U));
  builder.set_pte(g_space, 0x20'0000, 1, pte_make(g_copy, PTE_V));
  model.note_table_change(builder);
  expect_true(model.check_response(0, ctx, load, pa_rsp(0xA300'0234)).ok, "new G-stage table");
  shoot(model, 0xF, make_action(SdKind::All, true, 9, 0, 0));
  expect_true(model.check_response(2, ctx, load, pa_rsp(0xA200'0234)).ok, "VS ALL keeps the G-stage cache");
  shoot(model, 0x1, make_action(SdKind::Vmid, false, 9, 0, 0));
  expect_true(!model.check_response(0, ctx, load, pa_rsp(0xA200'0234)).ok, "VMID covers G-stage pointers");
  expect_true(model.check_response(2, ctx, load, pa_rsp(0xA200'0234)).ok,
              "walk cache cleared before the hart's TLB");
  shoot(model, 0x4, make_action(SdKind::Vmid, false, 9, 0, 0));
  expect_true(!model.check_response(2, ctx, load, pa_rsp(0xA200'0234)).ok, "hart cleared later");
}

void offline_and_random() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);

  const int space = builder.new_space(Mode::Sv48);
  HartCtx ctx;
  ctx.satp = builder.satp(space, 2);
  builder.map(space, 0x1000, 0x9000'0000, 0, PTE_LEAF_RW);
  builder.take_journal();
  const XlateReq load = request(0x1000, Access::Load);

  // A hart taken offline and back comes back empty
  builder.map(space, 0x1000, 0x9100'0000, 0, PTE_LEAF_RW);
  model.note_table_change(builder);
  model.note_online(0xB);
  model.note_online(0xF);
  expect_true(!model.check_response(2, ctx, load, pa_rsp(0x9000'0000)).ok, "offline hart comes back empty");
  expect_true(model.check_response(1, ctx, load, pa_rsp(0x9000'0000)).ok, "online hart may keep old");

  // A change of ONLINE in flight allows done or skipped
  SdRequest sd;
  set_target(sd.targets, 1);
  sd.actions.push_back(make_action(SdKind::All, false, 0, 0, 0));
  const int id = model.note_doorbell(sd);
  model.note_online(0xD);
  expect_true(model.expect(id).allowed[1] == ((1u << ST_DONE) | (1u << ST_SKIPPED)), "online change in flight");
  model.note_online(0xF);

  // ALL of every scope to every hart covers everything older
  shoot(model, 0xF, make_action(SdKind::All, false, 0, 0, 0));
  expect_true(!model.check_response(1, ctx, load, pa_rsp(0x9000'0000)).ok, "scope S ALL");
  Action every = make_action(SdKind::All, false, 0, 0, 0);
  every.every = true;
  shoot(model, 0xF, every);

  // Payload in memory
  std::vector<Action> actions = {make_action(SdKind::Addr, false, 0, 0x4000'0000, 3), every};
  write_payload(mem, 0x7000'0000, actions);
  const std::vector<Action> back = read_payload(mem, 0x7000'0000, 2);
  expect_true(back.size() == 2 && back[0].address == 0x4000'0000 && back[0].pages == 3 && back[1].every,
              "payload round trip");

  // Random tables give a mix of answers and never more than 4 reads single stage
  RandomFill fill;
  fill.va_base = 0x10'0000'0000;
  fill.clear_ad = true;
  const std::vector<RandomProbe> probes = builder.random_fill(space, 7, fill);
  unsigned faults = 0;
  unsigned translations = 0;
  bool reads_ok = true;
  for (const RandomProbe& probe : probes) {
    for (int access = 0; access < 6; ++access) {
      const WalkResult walk = model.walk(ctx, request(probe.va, static_cast<Access>(access % 3), access >= 3));
      (walk.rsp.fault ? faults : translations) += 1;
      reads_ok = reads_ok && walk.steps.size() <= 4 && (!walk.rsp.fault || walk.rsp.tval == probe.va);
    }
  }
  expect_true(faults > 20 && translations > 20 && reads_ok, "random tables",
              std::to_string(faults) + " faults " + std::to_string(translations) + " translations");
}

void random_two_stage() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x1000'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  const int g_space = builder.new_space(Mode::Sv48x4);
  const int vs_space = builder.new_space(Mode::Sv48, g_space, 0x1'0000'0000);
  HartCtx ctx;
  ctx.vsatp = builder.satp(vs_space, 4);
  ctx.hgatp = builder.hgatp(g_space, 2);
  ctx.vsum = true;

  RandomFill guest;
  guest.va_base = 0x7FFF'0000'0000;
  guest.pa_base = 0x4000'0000;
  guest.pa_span = 0x400'0000;
  guest.max_level = 1;
  guest.bad_percent = 10;
  const std::vector<RandomProbe> probes = builder.random_fill(vs_space, 11, guest);

  // Guest memory in 2 MiB pages, some split into random 4 KiB pages, and a
  // few VS table pages given bad G-stage leaves
  for (uint64_t gpa = 0x4000'0000; gpa < 0x4400'0000; gpa += 0x20'0000) {
    builder.map(g_space, gpa, 0x10'0000'0000 + gpa, 1, PTE_LEAF_RWX | PTE_U);
  }
  RandomFill host;
  host.mappings = 16;
  host.va_base = 0x4000'0000;
  host.va_span = 0x400'0000;
  host.pa_base = 0x20'0000'0000;
  host.max_level = 0;
  host.user_percent = 100;
  host.bad_percent = 30;
  builder.random_fill(g_space, 12, host);
  RandomFill tables = host;
  tables.mappings = 4;
  tables.va_base = 0x1'0000'0000;
  tables.va_span = 0x8000;
  tables.bad_percent = 100;
  builder.random_fill(g_space, 13, tables);

  unsigned kinds[4] = {0, 0, 0, 0};
  unsigned implicit = 0;
  unsigned most_reads = 0;
  for (const RandomProbe& probe : probes) {
    for (int access = 0; access < 3; ++access) {
      const WalkResult walk = model.walk(ctx, request(probe.va, static_cast<Access>(access), false, true));
      const uint8_t cause = walk.rsp.cause;
      kinds[!walk.rsp.fault ? 0 : cause >= 20 ? 2 : cause >= 12 ? 1 : 3] += 1;
      implicit += walk.rsp.implicit ? 1 : 0;
      most_reads = std::max(most_reads, static_cast<unsigned>(walk.steps.size()));
    }
  }
  expect_true(kinds[0] > 0 && kinds[1] > 0 && kinds[2] > 0 && kinds[3] == 0 && implicit > 0 && most_reads <= 24,
              "random two-stage tables",
              std::to_string(kinds[0]) + " translations " + std::to_string(kinds[1]) + " page " +
                  std::to_string(kinds[2]) + " guest (" + std::to_string(implicit) + " implicit) " +
                  std::to_string(most_reads) + " reads at most");
}

// =============================================================================
// Random remaps against a simple TLB that purges as specified
// =============================================================================

struct RemapCounts {
  unsigned refused = 0;
  unsigned stale = 0;
};

RemapCounts remap_run(uint64_t seed, bool purge_hart0) {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  const int space = builder.new_space(Mode::Sv39);
  HartCtx ctx;
  ctx.satp = builder.satp(space, 1);

  // 32 pages of 4 KiB and 4 of 2 MiB
  std::mt19937_64 rng(seed);
  auto page_va = [](unsigned page) {
    return page < 32 ? 0x4000'0000 + uint64_t{page} * 0x1000 : 0x5000'0000 + uint64_t{page - 32} * 0x20'0000;
  };
  auto remap = [&](unsigned page) {
    const int level = page < 32 ? 0 : 1;
    builder.map(space, page_va(page), 0x1'0000'0000 + (rng() % 4096) * (uint64_t{1} << level_shift(level)), level,
                PTE_LEAF_RW);
  };
  for (unsigned page = 0; page < 36; ++page) {
    remap(page);
  }
  builder.take_journal();

  // Per hart: page to cached base address
  std::vector<std::map<unsigned, uint64_t>> tlb(4);
  RemapCounts counts;
  for (int step = 0; step < 3000; ++step) {
    const unsigned op = rng() % 10;
    const unsigned page = rng() % 36;
    const unsigned hart = rng() % 4;
    if (op < 7) {
      const uint64_t offset = page < 32 ? (rng() % 512) * 8 : (rng() % 0x40000) * 8;
      const XlateReq req = request(page_va(page) + offset, Access::Load);
      auto hit = tlb[hart].find(page);
      if (hit == tlb[hart].end()) {
        const WalkResult walk = model.walk(ctx, req);
        hit = tlb[hart].emplace(page, walk.rsp.paddr - offset).first;
      }
      counts.stale += model.walk(ctx, req).rsp.paddr != hit->second + offset ? 1 : 0;
      counts.refused += model.check_response(hart, ctx, req, pa_rsp(hit->second + offset)).ok ? 0 : 1;
    } else if (op < 9) {
      remap(page);
      model.note_table_change(builder);
    } else {
      const uint64_t start = page_va(page) + (page < 32 ? 0 : (rng() % 512) * 0x1000);
      const uint16_t pages = static_cast<uint16_t>(1 + rng() % 8);
      const unsigned targets = 1 + static_cast<unsigned>(rng() % 15);
      shoot(model, targets, make_action(SdKind::Addr, false, 0, start, pages));
      for (unsigned target = 0; target < 4; ++target) {
        if (!(targets >> target & 1) || (target == 0 && !purge_hart0)) {
          continue;
        }
        for (auto it = tlb[target].begin(); it != tlb[target].end();) {
          const uint64_t size = it->first < 32 ? 0x1000 : 0x20'0000;
          const uint64_t base = page_va(it->first);
          const bool overlap = base < start + pages * uint64_t{0x1000} && start < base + size;
          it = overlap ? tlb[target].erase(it) : std::next(it);
        }
      }
    }
  }
  return counts;
}

// Same, with 4 KiB pages in four 2 MiB regions, non-leaf remaps and a walk
// cache shared by the harts that ASID and ALL actions clear
RemapCounts table_run(uint64_t seed, bool purge_walk_cache) {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  const int space = builder.new_space(Mode::Sv39);
  HartCtx ctx;
  ctx.satp = builder.satp(space, 1);
  std::mt19937_64 rng(seed);

  auto page_va = [](unsigned page) { return 0x4000'0000 + uint64_t{page / 8} * 0x20'0000 + (page % 8) * 0x1000; };
  auto target = [&]() { return 0x1'0000'0000 + (rng() % 4096) * uint64_t{0x1000}; };
  for (unsigned page = 0; page < 32; ++page) {
    builder.map(space, page_va(page), target(), 0, PTE_LEAF_RW);
  }
  builder.take_journal();

  // Walk cache: (level, VA >> level shift) to the next table
  std::map<std::pair<int, uint64_t>, uint64_t> walk_cache;
  auto walk = [&](uint64_t va) {
    uint64_t table = builder.root(space);
    int level = 2;
    for (int cached = 1; cached <= 2; ++cached) {
      auto hit = walk_cache.find({cached, va >> level_shift(cached)});
      if (hit != walk_cache.end()) {
        table = hit->second;
        level = cached - 1;
        break;
      }
    }
    for (;; --level) {
      const uint64_t pte = mem.read64(table + (va >> level_shift(level) & 0x1FF) * 8);
      if (!(pte & PTE_R)) {
        table = pte_phys(pte);
        walk_cache[{level, va >> level_shift(level)}] = table;
        continue;
      }
      return pte_phys(pte);
    }
  };

  std::vector<std::map<unsigned, uint64_t>> tlb(4);
  RemapCounts counts;
  for (int step = 0; step < 3000; ++step) {
    const unsigned op = rng() % 12;
    const unsigned page = rng() % 32;
    const unsigned hart = rng() % 4;
    if (op < 8) {
      const uint64_t offset = (rng() % 512) * 8;
      const XlateReq req = request(page_va(page) + offset, Access::Load);
      auto hit = tlb[hart].find(page);
      if (hit == tlb[hart].end()) {
        hit = tlb[hart].emplace(page, walk(page_va(page))).first;
      }
      counts.stale += model.walk(ctx, req).rsp.paddr != hit->second + offset ? 1 : 0;
      counts.refused += model.check_response(hart, ctx, req, pa_rsp(hit->second + offset)).ok ? 0 : 1;
    } else if (op == 8) {
      builder.map(space, page_va(page), target(), 0, PTE_LEAF_RW);
      model.note_table_change(builder);
    } else if (op == 9) {
      // Point the region at a changed copy of its leaf table
      const uint64_t old_table = pte_phys(builder.read_pte(space, page_va(page), 1));
      const uint64_t copy = builder.alloc_pages(1);
      for (uint64_t i = 0; i < 4096; i += 8) {
        mem.write64(copy + i, mem.read64(old_table + i));
      }
      mem.write64(copy + (page_va(page) >> 12 & 0x1FF) * 8, pte_make(target(), PTE_LEAF_RW));
      builder.set_pte(space, page_va(page), 1, pte_make(copy, PTE_V));
      model.note_table_change(builder);
    } else {
      const unsigned targets = 1 + static_cast<unsigned>(rng() % 15);
      const unsigned kind = rng() % 3;
      Action action = make_action(SdKind::Addr, false, 0, page_va(page), static_cast<uint16_t>(1 + rng() % 4));
      if (kind == 1) {
        action.kind = static_cast<uint8_t>(SdKind::Asid);
        action.asid = 1;
      } else if (kind == 2) {
        action.kind = static_cast<uint8_t>(SdKind::All);
      }
      shoot(model, targets, action);
      if (kind != 0 && purge_walk_cache) {
        walk_cache.clear();
      }
      for (unsigned hart_index = 0; hart_index < 4; ++hart_index) {
        if (!(targets >> hart_index & 1)) {
          continue;
        }
        for (auto it = tlb[hart_index].begin(); it != tlb[hart_index].end();) {
          const uint64_t base = page_va(it->first);
          const bool overlap = base < action.address + action.pages * uint64_t{0x1000} && action.address <= base;
          it = (kind != 0 || overlap) ? tlb[hart_index].erase(it) : std::next(it);
        }
      }
    }
  }
  return counts;
}

void remap_random() {
  for (uint64_t seed = 1; seed <= 4; ++seed) {
    const RemapCounts good = remap_run(seed, true);
    const RemapCounts bad = remap_run(seed, false);
    expect_true(good.refused == 0 && good.stale > 0, "random remaps, purging TLB",
                std::to_string(good.refused) + " refused, " + std::to_string(good.stale) + " stale");
    expect_true(bad.refused > 0, "random remaps, hart 0 never purged", "no stale answer caught");
    const RemapCounts tables = table_run(seed, true);
    const RemapCounts stuck = table_run(seed, false);
    expect_true(tables.refused == 0 && tables.stale > 0, "random table moves, walk cache purged",
                std::to_string(tables.refused) + " refused, " + std::to_string(tables.stale) + " stale");
    expect_true(stuck.refused > 0, "random table moves, walk cache never purged", "no stale answer caught");
  }
}

// =============================================================================
// Purge counts of the TLB shadow
// =============================================================================

void shadow_gpa() {
  WalkResult small_under_mega;
  small_under_mega.virt = true;
  small_under_mega.vaddr = 0x1000;
  small_under_mega.vmid = 5;
  small_under_mega.page_shift = 12;
  small_under_mega.g_page_shift = 21;
  small_under_mega.gpa = 0x4000'1000;

  WalkResult mega_under_small = small_under_mega;
  mega_under_small.vaddr = 0x20'0000;
  mega_under_small.page_shift = 21;
  mega_under_small.g_page_shift = 12;
  mega_under_small.gpa = 0x4220'0000;

  WalkResult giga_under_giga = small_under_mega;
  giga_under_giga.vaddr = 0x4000'0000;
  giga_under_giga.page_shift = 30;
  giga_under_giga.g_page_shift = 30;
  giga_under_giga.gpa = 0x8000'0000;

  const ShadowEntry small = shadow_entry(small_under_mega, false, false);
  const ShadowEntry fragment = shadow_entry(mega_under_small, false, false);
  const ShadowEntry giga = shadow_entry(giga_under_giga, false, true);
  expect_true(small.gbig, "4 KiB entry under a 2 MiB G-stage leaf is under a larger G-stage page");
  expect_true(!fragment.gbig && fragment.frag, "4 KiB piece of a 2 MiB guest page is a fragment");
  expect_true(giga.gbig, "1 GiB entry under a 1 GiB G-stage leaf, whose hash names one 2 MiB frame");

  // A GPA action far from every guest page: only the entry under the larger G-stage leaf goes
  TlbShadow shadow(Build::Hyp, 1);
  shadow.note_answer(0, 1, small_under_mega, false, false);
  shadow.note_answer(0, 1, mega_under_small, false, false);
  Action far;
  far.kind = static_cast<uint8_t>(SdKind::Gpa);
  far.vmid = 5;
  far.pages = 1;
  far.address = 0x7654'3000;
  expect_true(guest_frame_hash(far.address) != small.ghash && guest_frame_hash(far.address) != fragment.ghash,
              "GPA range hashes apart from both entries");
  const PurgeCount count = shadow.apply(0, far);
  expect_true(count.purged == 2 && count.overpurged == 2, "GPA removes the DTLB and L2 entries under the 2 MiB leaf",
              std::to_string(count.purged) + " purged, " + std::to_string(count.overpurged) + " overpurged");
  expect_true(shadow.entries(0, TlbArray::Dtlb) == 1 && shadow.entries(0, TlbArray::L2) == 1,
              "entries under a 4 KiB G-stage page stay");
}

// =============================================================================
// Reused ASID and VMID
// =============================================================================

void context_reuse() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  const uint64_t va = 0x4000'5000;
  const uint64_t g_flags = PTE_LEAF_RWX | PTE_U;

  // ASID 5 on root R1, then on R2
  const int first = builder.new_space(Mode::Sv48);
  const int second = builder.new_space(Mode::Sv48);
  builder.map(first, va, 0x9000'0000, 0, PTE_LEAF_RWX);
  builder.map(second, va, 0xA000'0000, 0, PTE_LEAF_RWX);

  // ASID 5 of VMID 3 on two VS roots over one G-stage, then the guest moved to another G-stage
  const int g_old = builder.new_space(Mode::Sv39x4);
  const int vs_old = builder.new_space(Mode::Sv39, g_old, 0x1'0000'0000);
  const int vs_new = builder.new_space(Mode::Sv39, g_old, 0x2'0000'0000);
  builder.map(vs_old, va, 0x6000'0000, 0, PTE_LEAF_RWX);
  builder.map(vs_new, va, 0x6000'1000, 0, PTE_LEAF_RWX);
  builder.map(g_old, 0x6000'0000, 0xB000'0000, 0, g_flags);
  builder.map(g_old, 0x6000'1000, 0xB000'1000, 0, g_flags);
  const int g_new = builder.new_space(Mode::Sv39x4);
  const int vs_moved = builder.copy_guest_space(vs_new, g_new);
  builder.map(g_new, 0x6000'1000, 0xC000'1000, 0, g_flags);
  builder.take_journal();

  HartCtx old_ctx;
  old_ctx.satp = builder.satp(first, 5);
  old_ctx.vsatp = builder.satp(vs_old, 5);
  old_ctx.hgatp = builder.hgatp(g_old, 3);
  HartCtx new_ctx = old_ctx;
  new_ctx.satp = builder.satp(second, 5);
  auto accepted = [&](unsigned hart, const HartCtx& ctx, bool virt, uint64_t pa) {
    return model.check_response(hart, ctx, request(va, Access::Load, false, virt), pa_rsp(pa)).ok;
  };

  // satp: the old tables' answer is taken until an ASID action has reached the hart
  expect_true(!accepted(0, new_ctx, false, 0x9000'0000), "reuse: old root refused unless told");
  model.note_context_reuse(Register::Satp, old_ctx.satp, new_ctx.satp);
  expect_true(accepted(0, new_ctx, false, 0x9000'0000), "reuse: old root before the shootdown");
  expect_true(accepted(0, new_ctx, false, 0xA000'0000), "reuse: new root");
  expect_true(accepted(0, old_ctx, false, 0x9000'0000), "reuse: an old request keeps its own tables");
  expect_true(!accepted(0, old_ctx, false, 0xA000'0000), "reuse: an old request never gets the new root");
  shoot(model, 1, make_action(SdKind::Addr, false, 0, va, 1));
  expect_true(accepted(0, new_ctx, false, 0x9000'0000), "reuse: an ADDR action keeps the walk caches");
  Action asid = make_action(SdKind::Asid, false, 0, 0, 0);
  asid.asid = 5;
  shoot(model, 1, asid);
  expect_true(!accepted(0, new_ctx, false, 0x9000'0000), "reuse: old root after the ASID action");
  expect_true(accepted(1, new_ctx, false, 0x9000'0000), "reuse: an untargeted hart may keep the old root");
  expect_true(accepted(0, old_ctx, false, 0x9000'0000), "reuse: an old request after completion");

  // vsatp under VMID 3: an ASID action of scope S does not cover it
  new_ctx.vsatp = builder.satp(vs_new, 5);
  expect_true(accepted(0, new_ctx, true, 0xB000'1000), "reuse: new VS root");
  expect_true(!accepted(0, new_ctx, true, 0xB000'0000), "reuse: old VS root refused unless told");
  model.note_context_reuse(Register::Vsatp, old_ctx.vsatp, new_ctx.vsatp, 3);
  expect_true(accepted(0, new_ctx, true, 0xB000'0000), "reuse: old VS root before the shootdown");
  shoot(model, 1, asid);
  expect_true(accepted(0, new_ctx, true, 0xB000'0000), "reuse: an ASID action of scope S keeps VS entries");
  Action vs_asid = make_action(SdKind::Asid, true, 3, 0, 0);
  vs_asid.asid = 5;
  shoot(model, 1, vs_asid);
  expect_true(!accepted(0, new_ctx, true, 0xB000'0000), "reuse: old VS root after the ASID action");

  // hgatp under VMID 3: the moved guest keeps its vsatp, and only a VMID action covers it
  HartCtx moved_ctx = new_ctx;
  moved_ctx.hgatp = builder.hgatp(g_new, 3);
  expect_true(builder.satp(vs_moved, 5) == new_ctx.vsatp, "reuse: a copied guest keeps its vsatp");
  expect_true(accepted(0, moved_ctx, true, 0xC000'1000), "reuse: moved guest");
  expect_true(!accepted(0, moved_ctx, true, 0xB000'1000), "reuse: old G-stage refused unless told");
  model.note_context_reuse(Register::Hgatp, new_ctx.hgatp, moved_ctx.hgatp);
  expect_true(accepted(0, moved_ctx, true, 0xB000'1000), "reuse: old G-stage before the shootdown");
  expect_true(!accepted(0, moved_ctx, true, 0xB000'0000), "reuse: a VS root covered before the move stays covered");
  shoot(model, 1, vs_asid);
  expect_true(accepted(0, moved_ctx, true, 0xB000'1000), "reuse: an ASID action keeps G-stage entries");
  shoot(model, 1, make_action(SdKind::Vmid, true, 3, 0, 0));
  expect_true(!accepted(0, moved_ctx, true, 0xB000'1000), "reuse: old G-stage after the VMID action");

  // A reset empties every TLB and walk cache
  model.note_context_reuse(Register::Satp, new_ctx.satp, old_ctx.satp);
  expect_true(accepted(0, old_ctx, false, 0xA000'0000), "reuse: back to the first root before a shootdown");
  model.note_reset();
  expect_true(!accepted(0, old_ctx, false, 0xA000'0000), "reuse: nothing after a reset");
}

// =============================================================================
// Requests of an earlier context
// =============================================================================

void earlier_context() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  const uint64_t va = 0x4000'5000;
  const uint64_t unmapped = 0x4000'6000;
  const uint64_t g_flags = PTE_LEAF_RWX | PTE_U;

  // ASID 5 on R1 and R2, ASID 6 on R3; the second page is mapped in R1 alone
  const int first = builder.new_space(Mode::Sv48);
  const int second = builder.new_space(Mode::Sv48);
  const int third = builder.new_space(Mode::Sv48);
  builder.map(first, va, 0x9000'0000, 0, PTE_LEAF_RWX);
  builder.map(first, unmapped, 0x9000'1000, 0, PTE_LEAF_RWX);
  builder.map(second, va, 0xA000'0000, 0, PTE_LEAF_RWX);
  builder.map(third, va, 0xD000'0000, 0, PTE_LEAF_RWX);

  // VMID 3 with two VS roots, the guest moved to a second G-stage, and VMID 4 over the first
  const int g_old = builder.new_space(Mode::Sv39x4);
  const int vs_old = builder.new_space(Mode::Sv39, g_old, 0x1'0000'0000);
  const int vs_new = builder.new_space(Mode::Sv39, g_old, 0x2'0000'0000);
  builder.map(vs_old, va, 0x6000'0000, 0, PTE_LEAF_RWX);
  builder.map(vs_new, va, 0x6000'1000, 0, PTE_LEAF_RWX);
  builder.map(g_old, 0x6000'0000, 0xB000'0000, 0, g_flags);
  builder.map(g_old, 0x6000'1000, 0xB000'1000, 0, g_flags);
  const int g_new = builder.new_space(Mode::Sv39x4);
  builder.copy_guest_space(vs_new, g_new);
  builder.map(g_new, 0x6000'1000, 0xC000'1000, 0, g_flags);
  builder.take_journal();

  HartCtx old_ctx;
  old_ctx.satp = builder.satp(first, 5);
  old_ctx.vsatp = builder.satp(vs_old, 5);
  old_ctx.hgatp = builder.hgatp(g_old, 3);
  HartCtx live = old_ctx;
  live.satp = builder.satp(second, 5);
  auto accepted = [&](const HartCtx& ctx, const HartCtx& live_ctx, uint64_t address, bool virt, const XlateRsp& rsp) {
    return model.check_response(0, ctx, request(address, Access::Load, false, virt), rsp, model.stamp(), &live_ctx)
        .ok;
  };

  // satp: the live tables' translation under the same ASID, never their fault
  expect_true(accepted(old_ctx, live, va, false, pa_rsp(0x9000'0000)), "earlier: own translation");
  expect_true(accepted(old_ctx, live, va, false, pa_rsp(0xA000'0000)), "earlier: the live tables' translation");
  const XlateRsp live_fault = model.walk(live, request(unmapped, Access::Load)).rsp;
  expect_true(live_fault.fault, "earlier: the second page faults in the live tables");
  expect_true(!accepted(old_ctx, live, unmapped, false, live_fault), "earlier: the live tables' fault refused");
  expect_true(accepted(old_ctx, live, unmapped, false, pa_rsp(0x9000'1000)),
              "earlier: own translation of a page the live tables lack");
  expect_true(!accepted(live, live, va, false, pa_rsp(0x9000'0000)), "earlier: a live request is checked exactly");
  HartCtx other_asid = live;
  other_asid.satp = builder.satp(third, 6);
  expect_true(!accepted(old_ctx, other_asid, va, false, pa_rsp(0xD000'0000)), "earlier: another ASID refused");
  HartCtx bare = live;
  bare.satp = 0;
  expect_true(!accepted(old_ctx, bare, va, false, pa_rsp(va)), "earlier: a Bare live context refused");

  // An older version of the live tables until a shootdown covers it
  builder.set_pte(second, va, 0, pte_make(0xA000'2000, builder.read_pte(second, va, 0) & 0x3FF));
  model.note_table_change(builder);
  expect_true(accepted(old_ctx, live, va, false, pa_rsp(0xA000'2000)), "earlier: the remapped live page");
  expect_true(accepted(old_ctx, live, va, false, pa_rsp(0xA000'0000)), "earlier: the live page before the remap");
  shoot(model, 1, make_action(SdKind::Addr, false, 0, va, 1));
  expect_true(!accepted(old_ctx, live, va, false, pa_rsp(0xA000'0000)),
              "earlier: the old live page after its shootdown");
  expect_true(accepted(old_ctx, live, va, false, pa_rsp(0xA000'2000)),
              "earlier: the remapped live page after the shootdown");

  // vsatp and hgatp under VMID 3, and no VS-stage of VMID 4
  HartCtx live_vs = old_ctx;
  live_vs.vsatp = builder.satp(vs_new, 5);
  expect_true(accepted(old_ctx, live_vs, va, true, pa_rsp(0xB000'1000)), "earlier: the live VS tables' translation");
  HartCtx moved = live_vs;
  moved.hgatp = builder.hgatp(g_new, 3);
  expect_true(accepted(live_vs, moved, va, true, pa_rsp(0xC000'1000)), "earlier: the moved guest's translation");
  expect_true(!accepted(live_vs, moved, va, true, pa_rsp(0xB000'0000)), "earlier: another VS root refused");
  HartCtx other_vmid = live_vs;
  other_vmid.hgatp = builder.hgatp(g_old, 4);
  HartCtx old_vmid4 = old_ctx;
  old_vmid4.hgatp = other_vmid.hgatp;
  expect_true(accepted(old_vmid4, other_vmid, va, true, pa_rsp(0xB000'1000)), "earlier: VMID 4 under its own tag");
  expect_true(!accepted(old_ctx, other_vmid, va, true, pa_rsp(0xB000'1000)), "earlier: another VMID refused");
}

// Stale translations covered by ADDR actions over the tag width: an address
// that differs above the tag, and a range that wraps to page 0
void scoreboard_tag_width() {
  for (const Build build : {Build::Hyp, Build::Native}) {
    const std::string name = build == Build::Hyp ? "HYP" : "NATIVE";
    SparseMem mem;
    PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
    PtModel model(mem, build, 4, 0);
    model.hyp_sv57 = true;
    const int space = builder.new_space(Mode::Sv57);
    HartCtx ctx;
    ctx.satp = builder.satp(space, 5);
    const uint64_t top = 0xFFFF'FFFF'FFFF'F000;
    builder.map(space, top, 0x9000'0000, 0, PTE_LEAF_RW);
    builder.map(space, 0, 0x9000'1000, 0, PTE_LEAF_RW);
    builder.map(space, 0xFF00'0000'0000'3000, 0x9000'3000, 0, PTE_LEAF_RW);
    builder.take_journal();
    builder.map(space, top, 0x9100'0000, 0, PTE_LEAF_RW);
    builder.map(space, 0, 0x9100'1000, 0, PTE_LEAF_RW);
    builder.map(space, 0xFF00'0000'0000'3000, 0x9100'3000, 0, PTE_LEAF_RW);
    model.note_table_change(builder);

    SdRequest shootdown;
    set_target(shootdown.targets, 0);
    Action wrap;
    wrap.kind = static_cast<uint8_t>(SdKind::Addr);
    wrap.pages = 2;
    wrap.address = top;
    Action alias = wrap;
    alias.pages = 1;
    alias.address = (build == Build::Hyp ? 0x0700'0000'0000'3000 : 0x0100'0000'0000'3000);
    shootdown.actions = {wrap, alias};
    const int id = model.note_doorbell(shootdown);
    std::array<uint8_t, SD_TARGETS> status{};
    status[0] = ST_DONE;
    uint8_t vector[32];
    uint8_t record[16];
    complete(model, id, status, false, false, vector, record);
    expect_true(model.note_completion(id, vector, record).ok, name + ": completion of the wrapping request");
    expect_true(!model.check_response(0, ctx, request(top | 8, Access::Load), pa_rsp(0x9000'0008)).ok,
                name + ": old top page after a range from it");
    expect_true(!model.check_response(0, ctx, request(8, Access::Load), pa_rsp(0x9000'1008)).ok,
                name + ": old page 0 after a range that wraps to it");
    expect_true(!model.check_response(0, ctx, request(0xFF00'0000'0000'3008, Access::Load), pa_rsp(0x9000'3008)).ok,
                name + ": old page after an action that differs above the tag");
  }
}

// Shadow page compares over the tag: VA[58:12] in HYP, VA[56:12] in NATIVE
void shadow_tag_width() {
  WalkResult high;
  high.vaddr = 0xFF00'0000'0000'1000;
  high.page_shift = 12;
  high.asid = 3;
  WalkResult low = high;
  low.vaddr = 0x0000'0000'0000'0000;

  Action addr;
  addr.kind = static_cast<uint8_t>(SdKind::Addr);
  addr.pages = 1;

  struct Case {
    Build build;
    uint64_t alias;
    uint64_t top_page;
  };
  const Case cases[] = {{Build::Hyp, 0x0700'0000'0000'1000, 0x07FF'FFFF'FFFF'F000},
                        {Build::Native, 0x0100'0000'0000'1000, 0x01FF'FFFF'FFFF'F000}};
  for (const Case& item : cases) {
    const std::string name = item.build == Build::Hyp ? "HYP" : "NATIVE";
    TlbShadow shadow(item.build, 1);
    shadow.note_answer(0, 1, high, false, false);
    addr.address = item.alias;
    const PurgeCount count = shadow.apply(0, addr);
    expect_true(count.purged == 2 && count.overpurged == 0,
                name + ": ADDR action that differs only above the tag removes the page");

    // A range from the top page of the tag wraps to page 0
    shadow.note_answer(0, 1, low, false, false);
    addr.address = item.top_page;
    addr.pages = 2;
    const PurgeCount wrapped = shadow.apply(0, addr);
    expect_true(wrapped.purged == 2, name + ": ADDR range wraps at the top of the tag");
    addr.pages = 1;
  }

  // A slow answer inside a whole 256 TiB L1 entry may be a replay hit, so its
  // L2 piece is only possible
  WalkResult huge;
  huge.vaddr = 0x0055'0000'0000'0010;
  huge.page_shift = 48;
  huge.asid = 3;
  WalkResult other_gib = huge;
  other_gib.vaddr = 0x0055'0001'0000'0010;
  TlbShadow shadow(Build::Hyp, 1);
  shadow.note_answer(0, 1, huge, false, false);
  shadow.note_answer(0, 1, other_gib, false, false);
  Action all;
  all.kind = static_cast<uint8_t>(SdKind::All);
  all.every = true;
  const PurgeCount count = shadow.apply(0, all);
  expect_true(count.purged == 2 && count.maybe_purged == 1 && count.overpurged == 0,
              "slow answer inside a whole L1 entry leaves a possible L2 piece");
}

// =============================================================================
// Sv57 and Sv57x4 in the HYP build
// =============================================================================

constexpr uint64_t kGuestLeaf = PTE_LEAF_RWX | PTE_U;
constexpr uint64_t kOffset = 0x9A8;

// PTE reads of a walk that completes: every VS-stage table address and the
// final guest physical address go through the G-stage
size_t full_walk_reads(unsigned vs_levels, unsigned g_levels) { return vs_levels * (g_levels + 1) + g_levels; }

// VPN[level] of an address
uint64_t vpn(uint64_t va, int level) { return va >> (12 + 9 * level) & 0x1FF; }

void expect_reads(const WalkResult& walk, size_t reads, const std::string& name) {
  expect_true(walk.steps.size() == reads, name + ", PTE reads",
              std::to_string(walk.steps.size()) + " read, " + std::to_string(reads) + " expected");
}

HartCtx guest_ctx(const PtBuilder& builder, int vs_space, int g_space) {
  HartCtx ctx;
  ctx.vsatp = vs_space >= 0 ? builder.satp(vs_space, 6) : 0;
  ctx.hgatp = g_space >= 0 ? builder.hgatp(g_space, 12) : 0;
  return ctx;
}

std::string mode_name(Mode mode) {
  static const char* kNames[] = {"Bare", "Sv39", "Sv48", "Sv57", "Sv39x4", "Sv48x4", "Sv57x4"};
  return kNames[static_cast<int>(mode)];
}

// Every VS-stage mode over every G-stage mode, one 4 KiB page each
void sv57_combinations() {
  const Mode vs_modes[] = {Mode::Bare, Mode::Sv39, Mode::Sv48, Mode::Sv57};
  const Mode g_modes[] = {Mode::Bare, Mode::Sv39x4, Mode::Sv48x4, Mode::Sv57x4};

  // Page of each VS-stage mode, the top VPN bits in use
  const uint64_t vs_page[] = {0, 0x0000'0034'5678'9000, 0xFFFF'8765'4321'0000, 0x00AB'CDEF'1234'5000};

  // Guest page of each G-stage mode under a paged VS-stage, and the address of
  // a Bare VS-stage (bit 58 set under Sv57x4)
  const uint64_t g_page[] = {0x0000'00C0'1234'5000, 0x0000'01AB'CDE0'3000, 0x0003'2100'4567'8000,
                             0x00F5'4321'0987'6000};
  const uint64_t bare_page[] = {0xFF12'3456'789A'B000, 0x0000'01AB'CDE0'3000, 0x0003'2100'4567'8000,
                                0x04AB'CDEF'1234'5000};
  const uint64_t host_page = 0x0000'0ABC'DEF0'1000;

  for (int v = 0; v < 4; ++v) {
    for (int g = 0; g < 4; ++g) {
      const std::string name = mode_name(vs_modes[v]) + " over " + mode_name(g_modes[g]);
      SparseMem mem;
      PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
      PtModel model(mem, Build::Hyp, 4, 0);
      model.hyp_sv57 = true;

      const int g_space = g > 0 ? builder.new_space(g_modes[g]) : -1;
      int vs_space = -1;
      if (v > 0) {
        vs_space = g_space >= 0 ? builder.new_space(vs_modes[v], g_space, 0x2'0000'0000)
                                : builder.new_space(vs_modes[v]);
      }
      const uint64_t va = v > 0 ? vs_page[v] : bare_page[g];
      const uint64_t gpa = v > 0 ? g_page[g] : bare_page[g];
      if (v > 0) {
        builder.map(vs_space, va, gpa, 0, PTE_LEAF_RWX);
      }
      if (g > 0) {
        builder.map(g_space, gpa, host_page, 0, kGuestLeaf);
      }
      const HartCtx ctx = guest_ctx(builder, vs_space, g_space);

      // Expected answer by hand
      uint64_t pa = host_page | kOffset;
      if (g == 0) {
        pa = (gpa | kOffset) & 0x00FF'FFFF'FFFF'FFFF;
      }
      const unsigned vs_levels = v > 0 ? static_cast<unsigned>(v) + 2 : 0;
      const unsigned g_levels = g > 0 ? static_cast<unsigned>(g) + 2 : 0;
      const WalkResult walk = model.walk(ctx, request(va | kOffset, Access::Load, false, true));
      expect_true(!walk.rsp.fault && walk.rsp.paddr == pa, name, to_string(walk.rsp));
      expect_reads(walk, full_walk_reads(vs_levels, g_levels), name);

      // The next page is mapped in neither stage
      const uint64_t next = (va | kOffset) + 0x1000;
      if (v > 0) {
        const WalkResult miss = model.walk(ctx, request(next, Access::Store, false, true));
        expect_fault(model, ctx, request(next, Access::Store, false, true), EXC_STORE_PAGE, 0, false,
                     name + ", VS-stage leaf missing");
        expect_reads(miss, full_walk_reads(vs_levels, g_levels) - g_levels, name + ", VS-stage leaf missing");
      } else if (g > 0) {
        expect_fault(model, ctx, request(next, Access::Fetch, false, true), EXC_INST_GUEST, next >> 2, false,
                     name + ", G-stage leaf missing");
      } else {
        expect_pa(model, ctx, request(next, Access::Fetch, false, true), next & 0x00FF'FFFF'FFFF'FFFF,
                  name + ", next page");
      }
    }
  }
}

// Range checks of Sv57, of the 59-bit guest physical address and its root
void sv57_ranges() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  model.hyp_sv57 = true;

  const int g_space = builder.new_space(Mode::Sv57x4);
  const int vs_space = builder.new_space(Mode::Sv57, g_space, 0x2'0000'0000);
  const int plain = builder.new_space(Mode::Sv57);
  HartCtx ctx = guest_ctx(builder, vs_space, g_space);
  ctx.satp = builder.satp(plain, 2);
  HartCtx vs_bare = ctx;
  vs_bare.vsatp = 0;

  // Highest and lowest pages of Sv57, at V=0 and V=1
  builder.map(plain, 0x00FF'FFFF'FFFF'F000, 0x9000'1000, 0, PTE_LEAF_RW);
  builder.map(plain, 0xFF00'0000'0000'0000, 0x9000'2000, 0, PTE_LEAF_RW);
  builder.map(vs_space, 0x00FF'FFFF'FFFF'F000, 0x1000'0000, 0, PTE_LEAF_RW);
  builder.map(vs_space, 0xFF00'0000'0000'0000, 0x1000'1000, 0, PTE_LEAF_RW);
  builder.map(g_space, 0x1000'0000, 0xA000'0000, 0, kGuestLeaf);
  builder.map(g_space, 0x1000'1000, 0xA000'1000, 0, kGuestLeaf);
  expect_pa(model, ctx, request(0x00FF'FFFF'FFFF'FFF8, Access::Load), 0x9000'1FF8, "sv57 V=0 top of the low half");
  expect_pa(model, ctx, request(0xFF00'0000'0000'0010, Access::Store), 0x9000'2010,
            "sv57 V=0 bottom of the high half");
  expect_pa(model, ctx, request(0x00FF'FFFF'FFFF'FFF8, Access::Load, false, true), 0xA000'0FF8,
            "sv57 V=1 top of the low half");
  expect_pa(model, ctx, request(0xFF00'0000'0000'0010, Access::Store, false, true), 0xA000'1010,
            "sv57 V=1 bottom of the high half");

  // Not sign extended from bit 56: a page fault before any PTE read
  const uint64_t bad_va[] = {0x0100'0000'0000'0000, 0xFE00'0000'0000'0000, 0x8000'0000'0000'1000,
                             0x7FFF'FFFF'FFFF'F000, 0x00FF'FFFF'FFFF'F000 | uint64_t{1} << 63};
  for (uint64_t va : bad_va) {
    expect_fault(model, ctx, request(va, Access::Load), EXC_LOAD_PAGE, 0, false, "sv57 V=0 VA not sign extended");
    expect_fault(model, ctx, request(va, Access::Fetch, true, true), EXC_INST_PAGE, 0, false,
                 "sv57 V=1 VA not sign extended");
    expect_reads(model.walk(ctx, request(va, Access::Load, false, true)), 0, "sv57 VA not sign extended");
  }

  // Guest physical address bits 63:59 with a Bare VS-stage
  for (unsigned bit = 59; bit < 64; ++bit) {
    const uint64_t gpa = uint64_t{1} << bit | 0x1000'0010;
    expect_fault(model, vs_bare, request(gpa, Access::Load, false, true), EXC_LOAD_GUEST, gpa >> 2, false,
                 "GPA bit " + std::to_string(bit) + " set under Sv57x4");
    expect_reads(model.walk(vs_bare, request(gpa, Access::Store, false, true)), 0,
                 "GPA bit " + std::to_string(bit) + " set under Sv57x4");
  }
  expect_pa(model, vs_bare, request(0x1000'0010, Access::Load, false, true), 0xA000'0010, "GPA below bit 59");

  // Pages that differ only in bit 57 or 58 of the guest physical address
  const uint64_t low = 0x0000'1234'5678'9000;
  const uint64_t bits[] = {0, uint64_t{1} << 57, uint64_t{1} << 58, uint64_t{3} << 57};
  for (int i = 0; i < 4; ++i) {
    builder.map(g_space, low | bits[i], 0xB000'0000 + 0x1000 * static_cast<uint64_t>(i), 0, kGuestLeaf);
  }
  for (int i = 0; i < 4; ++i) {
    const uint64_t gpa = low | bits[i] | 0x128;
    const WalkResult walk = model.walk(vs_bare, request(gpa, Access::Load, false, true));
    expect_true(!walk.rsp.fault && walk.rsp.paddr == 0xB000'0128 + 0x1000 * static_cast<uint64_t>(i),
                "VS Bare over Sv57x4, GPA bits 58:57 = " + std::to_string(i), to_string(walk.rsp));

    // Root index is GPA[58:48]
    const uint64_t root_index = (low | bits[i]) >> 48 & 0x7FF;
    expect_true(walk.steps.size() == 5 && walk.steps[0].addr == builder.root(g_space) + 8 * root_index,
                "Sv57x4 root index from GPA[58:48], bits 58:57 = " + std::to_string(i));
  }

  // The 16 KiB root: index 0x7FF is in its fourth page
  builder.map(g_space, 0x07FF'0000'0000'0000, 0xB100'0000, 0, kGuestLeaf);
  const WalkResult top = model.walk(vs_bare, request(0x07FF'0000'0000'0040, Access::Load, false, true));
  expect_true(!top.rsp.fault && top.rsp.paddr == 0xB100'0040 && !top.steps.empty() &&
                  top.steps[0].addr == builder.root(g_space) + 0x3FF8,
              "Sv57x4 last root entry", to_string(top.rsp));
  expect_true(builder.root(g_space) % 0x4000 == 0 && builder.hgatp(g_space, 12) >> 60 == 10 &&
                  (builder.hgatp(g_space, 12) & 0xFFF'FFFF'FFFF) == builder.root(g_space) >> 12,
              "Sv57x4 root aligned to 16 KiB in hgatp");

  // Narrower G-stage modes keep their own widths
  HartCtx narrow = vs_bare;
  const int g48 = builder.new_space(Mode::Sv48x4);
  narrow.hgatp = builder.hgatp(g48, 12);
  expect_fault(model, narrow, request(uint64_t{1} << 50, Access::Load, false, true), EXC_LOAD_GUEST,
               uint64_t{1} << 48, false, "GPA bit 50 set under Sv48x4");

  // An Sv57 VS-stage whose root lies above the Sv39x4 range: the builder's
  // G-stage mapping of it wraps, and the walk faults on the root's address
  const int g39 = builder.new_space(Mode::Sv39x4);
  const int vs_high = builder.new_space(Mode::Sv57, g39, uint64_t{1} << 41);
  HartCtx high = guest_ctx(builder, vs_high, g39);
  const uint64_t va = 0x00AB'CDEF'1234'5000;
  const uint64_t root_pte = (uint64_t{1} << 41) + 8 * vpn(va, 4);
  expect_fault(model, high, request(va, Access::Store, false, true), EXC_STORE_GUEST, root_pte >> 2, true,
               "Sv57 root above the Sv39x4 range");
  expect_reads(model.walk(high, request(va, Access::Store, false, true)), 0, "Sv57 root above the Sv39x4 range");
}

// Faults at every level of both stages of Sv57 over Sv57x4. The VS-stage
// tables of one page take guest pages in order from the table base, root
// first, so the guest physical address of each VS-stage PTE is known.
void sv57_levels() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  model.hyp_sv57 = true;

  const uint64_t table_base = 0x2'0000'0000;
  const int g_space = builder.new_space(Mode::Sv57x4);
  const int vs_space = builder.new_space(Mode::Sv57, g_space, table_base);
  const uint64_t va = 0x00AB'CDEF'1234'5000;
  const uint64_t gpa = 0x00F5'4321'0987'6000;
  builder.map(vs_space, va, gpa, 0, PTE_LEAF_RWX);
  builder.map(g_space, gpa, 0x0ABC'DEF0'1000, 0, kGuestLeaf);
  const HartCtx ctx = guest_ctx(builder, vs_space, g_space);
  const uint64_t address = va | kOffset;
  const uint64_t final_gpa = gpa | kOffset;
  const Access accesses[] = {Access::Load, Access::Store, Access::Fetch};
  const uint8_t page_cause[] = {EXC_LOAD_PAGE, EXC_STORE_PAGE, EXC_INST_PAGE};
  const uint8_t guest_cause[] = {EXC_LOAD_GUEST, EXC_STORE_GUEST, EXC_INST_GUEST};

  uint64_t table_gpa[5];
  uint64_t pte_gpa[5];
  for (int level = 4; level >= 0; --level) {
    table_gpa[level] = table_base + 0x1000 * static_cast<uint64_t>(4 - level);
    pte_gpa[level] = table_gpa[level] + 8 * vpn(va, level);
    expect_true(builder.pte_guest_addr(vs_space, va, level) == pte_gpa[level],
                "builder places VS level " + std::to_string(level) + " table in order");
  }
  expect_pa(model, ctx, request(address, Access::Load, false, true), 0x0ABC'DEF0'19A8, "Sv57 over Sv57x4");
  expect_reads(model.walk(ctx, request(address, Access::Load, false, true)), 35, "Sv57 over Sv57x4");

  // VS-stage: a faulting PTE at each level, page fault after (5 - level) tables
  for (int level = 4; level >= 0; --level) {
    const uint64_t saved = builder.read_pte(vs_space, va, level);
    uint64_t bad = 0;
    std::string kind;
    switch (level) {
      case 4: bad = saved & ~PTE_V; kind = "V clear"; break;
      case 3: bad = saved | PTE_A; kind = "pointer with A"; break;
      case 2: bad = pte_make(gpa & ~uint64_t{0x3FFF'FFFF}, PTE_V | PTE_W | PTE_A | PTE_D); kind = "W without R"; break;
      case 1: bad = pte_make((gpa & ~uint64_t{0x1F'FFFF}) | 0x1000, PTE_LEAF_RWX); kind = "misaligned 2 MiB leaf"; break;
      default: bad = saved | uint64_t{1} << 54; kind = "reserved bit 54"; break;
    }
    builder.set_pte(vs_space, va, level, bad);
    const int pick = level % 3;
    const std::string name = "VS level " + std::to_string(level) + " " + kind;
    expect_fault(model, ctx, request(address, accesses[pick], false, true), page_cause[pick], 0, false, name);
    expect_reads(model.walk(ctx, request(address, accesses[pick], false, true)), 6 * static_cast<size_t>(5 - level),
                 name);
    builder.set_pte(vs_space, va, level, saved);
  }

  // Leaf checks of the last level
  const uint64_t leaf = builder.read_pte(vs_space, va, 0);
  builder.set_pte(vs_space, va, 0, pte_make(gpa, PTE_V));
  expect_fault(model, ctx, request(address, Access::Load, false, true), EXC_LOAD_PAGE, 0, false,
               "VS pointer at level 0");
  builder.set_pte(vs_space, va, 0, leaf);
  expect_fault(model, ctx, request(address, Access::Load, true, true), EXC_LOAD_PAGE, 0, false,
               "VU load of a VS page without U");
  builder.set_pte(vs_space, va, 0, (leaf | PTE_U) & ~PTE_A);
  expect_fault(model, ctx, request(address, Access::Fetch, true, true), EXC_INST_PAGE, 0, false,
               "VS leaf A clear, henvcfg.ADUE clear");
  builder.set_pte(vs_space, va, 0, leaf);

  // G-stage of the final address: a faulting PTE at each level
  for (int level = 4; level >= 0; --level) {
    const uint64_t saved = builder.read_pte(g_space, gpa, level);
    uint64_t bad = 0;
    std::string kind;
    switch (level) {
      case 4: bad = 0; kind = "invalid"; break;
      case 3: bad = saved | PTE_U; kind = "pointer with U"; break;
      case 2: bad = pte_make(0x4000'0000, PTE_V | PTE_W | PTE_U | PTE_A | PTE_D); kind = "W without R"; break;
      case 1: bad = pte_make(0x0ABC'DEE0'1000, kGuestLeaf); kind = "misaligned 2 MiB leaf"; break;
      default: bad = saved & ~PTE_U; kind = "leaf without U"; break;
    }
    builder.set_pte(g_space, gpa, level, bad);
    const int pick = level % 3;
    const std::string name = "G level " + std::to_string(level) + " " + kind + " for the final address";
    expect_fault(model, ctx, request(address, accesses[pick], false, true), guest_cause[pick], final_gpa >> 2,
                 false, name);
    expect_reads(model.walk(ctx, request(address, accesses[pick], false, true)), 30 + static_cast<size_t>(5 - level),
                 name);
    builder.set_pte(g_space, gpa, level, saved);
  }
  const uint64_t g_leaf = builder.read_pte(g_space, gpa, 0);
  builder.set_pte(g_space, gpa, 0, g_leaf & ~PTE_W);
  expect_fault(model, ctx, request(address, Access::Store, false, true), EXC_STORE_GUEST, final_gpa >> 2, false,
               "G leaf without W");
  builder.set_pte(g_space, gpa, 0, g_leaf & ~PTE_A);
  expect_fault(model, ctx, request(address, Access::Load, false, true), EXC_LOAD_GUEST, final_gpa >> 2, false,
               "G leaf A clear, menvcfg.ADUE clear");
  builder.set_pte(g_space, gpa, 0, g_leaf);

  // G-stage of each VS-stage table: implicit guest-page faults
  for (int level = 4; level >= 0; --level) {
    const uint64_t saved = builder.read_pte(g_space, table_gpa[level], 0);
    builder.set_pte(g_space, table_gpa[level], 0, saved & ~PTE_V);
    const int pick = level % 3;
    const std::string name = "G leaf of the VS level " + std::to_string(level) + " table";
    expect_fault(model, ctx, request(address, accesses[pick], false, true), guest_cause[pick],
                 pte_gpa[level] >> 2, true, name);
    expect_reads(model.walk(ctx, request(address, accesses[pick], false, true)),
                 6 * static_cast<size_t>(4 - level) + 5, name);
    builder.set_pte(g_space, table_gpa[level], 0, saved);
  }
  for (int g_level = 4; g_level >= 1; --g_level) {
    const uint64_t saved = builder.read_pte(g_space, table_gpa[4], g_level);
    builder.set_pte(g_space, table_gpa[4], g_level, 0);
    const std::string name = "G level " + std::to_string(g_level) + " of the VS root";
    expect_fault(model, ctx, request(address, Access::Load, false, true), EXC_LOAD_GUEST, pte_gpa[4] >> 2, true,
                 name);
    expect_reads(model.walk(ctx, request(address, Access::Load, false, true)), static_cast<size_t>(5 - g_level),
                 name);
    builder.set_pte(g_space, table_gpa[4], g_level, saved);
  }

  // VS-stage permission fault ahead of a G-stage fault of the final address
  builder.set_pte(g_space, gpa, 0, 0);
  builder.set_pte(vs_space, va, 0, leaf & ~PTE_W);
  expect_fault(model, ctx, request(address, Access::Store, false, true), EXC_STORE_PAGE, 0, false,
               "VS permission before the G-stage of the final address");

  // The VS-stage A update is a guest store, checked before the final address
  HartCtx updating = ctx;
  updating.hadue = true;
  builder.set_pte(vs_space, va, 0, leaf & ~PTE_A);
  const uint64_t leaf_table = builder.read_pte(g_space, table_gpa[0], 0);
  builder.set_pte(g_space, table_gpa[0], 0, leaf_table & ~PTE_W);
  expect_fault(model, updating, request(address, Access::Load, false, true), EXC_LOAD_GUEST, pte_gpa[0] >> 2, true,
               "VS A update through a read-only G page before the final address");
  builder.set_pte(g_space, table_gpa[0], 0, leaf_table & ~PTE_D);
  expect_fault(model, updating, request(address, Access::Load, false, true), EXC_LOAD_GUEST, pte_gpa[0] >> 2, true,
               "VS A update through a clean G page, menvcfg.ADUE clear");
  builder.set_pte(g_space, table_gpa[0], 0, leaf_table);
  expect_fault(model, updating, request(address, Access::Fetch, false, true), EXC_INST_GUEST, final_gpa >> 2, false,
               "VS leaf updated, then the final address faults");
  builder.set_pte(g_space, gpa, 0, g_leaf);

  // A and D in both stages: the VS leaf, then the G leaf of the final address
  updating.adue = true;
  const uint64_t vs_clean = leaf & ~(PTE_A | PTE_D);
  const uint64_t g_clean = g_leaf & ~(PTE_A | PTE_D);
  builder.set_pte(vs_space, va, 0, vs_clean);
  builder.set_pte(g_space, gpa, 0, g_clean);
  const WalkResult store = model.walk(updating, request(address, Access::Store, false, true));
  const uint64_t vs_leaf_pa = builder.pte_addr(vs_space, va, 0);
  const uint64_t g_leaf_pa = builder.pte_addr(g_space, gpa, 0);
  expect_true(!store.rsp.fault && store.rsp.paddr == 0x0ABC'DEF0'19A8 && store.updates.size() == 2 &&
                  store.updates[0].addr == vs_leaf_pa && store.updates[0].compare == vs_clean &&
                  store.updates[0].swap == (vs_clean | PTE_A | PTE_D) && store.updates[1].addr == g_leaf_pa &&
                  store.updates[1].compare == g_clean && store.updates[1].swap == (g_clean | PTE_A | PTE_D),
              "store sets A and D in both stages", to_string(store.rsp));
  const WalkResult load = model.walk(updating, request(address, Access::Load, false, true));
  expect_true(!load.rsp.fault && load.updates.size() == 2 && load.updates[0].swap == (vs_clean | PTE_A) &&
                  load.updates[1].swap == (g_clean | PTE_A),
              "load sets A in both stages");
  HartCtx vs_only = updating;
  vs_only.adue = false;
  expect_fault(model, vs_only, request(address, Access::Load, false, true), EXC_LOAD_GUEST, final_gpa >> 2, false,
               "VS A set, G A clear without menvcfg.ADUE");

  // The G leaf of a VS table page set by an implicit access: D too when the
  // walk writes the VS PTE through it
  builder.set_pte(vs_space, va, 0, leaf & ~PTE_A);
  builder.set_pte(g_space, gpa, 0, g_leaf);
  builder.set_pte(g_space, table_gpa[0], 0, leaf_table & ~(PTE_A | PTE_D));
  const WalkResult implicit = model.walk(updating, request(address, Access::Load, false, true));
  const uint64_t table_leaf_pa = builder.pte_addr(g_space, table_gpa[0], 0);
  const uint64_t table_clean = leaf_table & ~(PTE_A | PTE_D);
  expect_true(!implicit.rsp.fault && implicit.updates.size() == 3 && implicit.updates[0].addr == table_leaf_pa &&
                  implicit.updates[0].swap == (table_clean | PTE_A) && implicit.updates[1].addr == table_leaf_pa &&
                  implicit.updates[1].compare == (table_clean | PTE_A) &&
                  implicit.updates[1].swap == (table_clean | PTE_A | PTE_D) && implicit.updates[2].addr == vs_leaf_pa &&
                  implicit.updates[2].swap == (leaf | PTE_A),
              "G A on the table read, G D and VS A on the update", std::to_string(implicit.updates.size()));
}

// 256 TiB leaves in each stage and in both, and the entries they give
void sv57_largest_pages() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  model.hyp_sv57 = true;

  const int g_space = builder.new_space(Mode::Sv57x4);
  const int vs_space = builder.new_space(Mode::Sv57, g_space, 0x2'0000'0000);
  const int plain = builder.new_space(Mode::Sv57);
  HartCtx ctx = guest_ctx(builder, vs_space, g_space);
  ctx.satp = builder.satp(plain, 2);
  HartCtx vs_bare = ctx;
  vs_bare.vsatp = 0;

  // V=0
  builder.map(plain, 0xFFFF'0000'0000'0000, 0x0003'0000'0000'0000, 4, PTE_LEAF_RW);
  expect_pa(model, ctx, request(0xFFFF'8765'4321'0FF0, Access::Load), 0x0003'8765'4321'0FF0, "V=0 256 TiB leaf");

  // VS-stage 256 TiB leaf over a 4 KiB G-stage page: a fragment
  builder.map(vs_space, 0x0012'0000'0000'0000, 0x0034'0000'0000'0000, 4, PTE_LEAF_RWX);
  builder.map(g_space, 0x0034'3456'789A'B000, 0x9100'0000, 0, kGuestLeaf);
  const WalkResult vs_big = model.walk(ctx, request(0x0012'3456'789A'BCD0, Access::Load, false, true));
  expect_true(!vs_big.rsp.fault && vs_big.rsp.paddr == 0x9100'0CD0 && vs_big.page_shift == 48 &&
                  vs_big.g_page_shift == 12 && vs_big.gpa == 0x0034'3456'789A'BCD0,
              "VS 256 TiB leaf over a 4 KiB G page", to_string(vs_big.rsp));
  expect_reads(vs_big, 6 + 5, "VS 256 TiB leaf over a 4 KiB G page");
  const ShadowEntry fragment = shadow_entry(vs_big, false, false);
  expect_true(fragment.frag && fragment.shift == 12 && fragment.base == 0x0012'3456'789A'B000,
              "VS 256 TiB leaf over a 4 KiB G page is a 4 KiB fragment");
  expect_fault(model, ctx, request(0x0012'3456'789A'C000, Access::Load, false, true), EXC_LOAD_GUEST,
               0x0034'3456'789A'C000 >> 2, false, "next 4 KiB of the VS 256 TiB leaf unmapped in the G-stage");

  // G-stage 256 TiB leaf under a 4 KiB VS page
  builder.map(g_space, 0x0005'0000'0000'0000, 0x0007'0000'0000'0000, 4, kGuestLeaf);
  builder.map(vs_space, 0x00AB'CDEF'1234'5000, 0x0005'1234'5678'9000, 0, PTE_LEAF_RWX);
  const WalkResult g_big = model.walk(ctx, request(0x00AB'CDEF'1234'5008, Access::Store, false, true));
  expect_true(!g_big.rsp.fault && g_big.rsp.paddr == 0x0007'1234'5678'9008 && g_big.page_shift == 12 &&
                  g_big.g_page_shift == 48,
              "4 KiB VS page over a G 256 TiB leaf", to_string(g_big.rsp));
  const ShadowEntry small = shadow_entry(g_big, false, false);
  expect_true(!small.frag && small.gbig && small.shift == 12, "4 KiB VS page over a G 256 TiB leaf is whole");

  // Both stages 256 TiB, a VA of the upper half
  builder.map(vs_space, 0xFF80'0000'0000'0000, 0x0005'0000'0000'0000, 4, PTE_LEAF_RWX);
  const WalkResult both = model.walk(ctx, request(0xFF80'1234'5678'9ABC & ~uint64_t{7}, Access::Fetch, false, true));
  expect_true(!both.rsp.fault && both.rsp.paddr == 0x0007'1234'5678'9AB8 && both.page_shift == 48 &&
                  both.g_page_shift == 48,
              "256 TiB in both stages", to_string(both.rsp));
  const ShadowEntry l1 = shadow_entry(both, false, false);
  const ShadowEntry l2 = shadow_entry(both, false, true);
  expect_true(!l1.frag && l1.shift == 48 && l2.frag && l2.shift == 30,
              "256 TiB in both stages: whole in the L1, 1 GiB fragments in the L2");

  // VS-stage 256 TiB leaf over a 1 GiB G-stage page
  builder.map(vs_space, 0x0013'0000'0000'0000, 0x0036'0000'0000'0000, 4, PTE_LEAF_RWX);
  builder.map(g_space, 0x0036'0000'4000'0000, 0x0002'0000'0000'0000 + 0xC000'0000, 2, kGuestLeaf);
  const WalkResult giga = model.walk(ctx, request(0x0013'0000'5555'5550, Access::Load, false, true));
  expect_true(!giga.rsp.fault && giga.rsp.paddr == 0x0002'0000'D555'5550 && giga.g_page_shift == 30 &&
                  shadow_entry(giga, false, false).frag && shadow_entry(giga, false, false).shift == 30,
              "VS 256 TiB leaf over a G 1 GiB page", to_string(giga.rsp));

  // G-stage 256 TiB leaf with bit 58 of the guest physical address set
  builder.map(g_space, 0x0400'0000'0000'0000, 0x0009'0000'0000'0000, 4, kGuestLeaf);
  const WalkResult high = model.walk(vs_bare, request(0x0400'ABCD'1234'5678, Access::Load, false, true));
  expect_true(!high.rsp.fault && high.rsp.paddr == 0x0009'ABCD'1234'5678 && high.page_shift == 48 &&
                  high.steps.size() == 1 && high.steps[0].addr == builder.root(g_space) + 8 * 0x400,
              "VS Bare over a G 256 TiB leaf at GPA bit 58", to_string(high.rsp));

  // Misaligned 256 TiB leaves
  builder.map(vs_space, 0x0014'0000'0000'0000, 0x0034'0000'0000'1000, 4, PTE_LEAF_RWX);
  expect_fault(model, ctx, request(0x0014'0000'0000'0000, Access::Load, false, true), EXC_LOAD_PAGE, 0, false,
               "misaligned VS 256 TiB leaf");
  builder.map(plain, 0x0014'0000'0000'0000, 0x0003'0080'0000'0000, 4, PTE_LEAF_RW);
  expect_fault(model, ctx, request(0x0014'0000'0000'0000, Access::Store), EXC_STORE_PAGE, 0, false,
               "misaligned V=0 256 TiB leaf");
  builder.map(g_space, 0x0006'0000'0000'0000, 0x0008'0000'0020'0000, 4, kGuestLeaf);
  builder.map(vs_space, 0x00AB'CDEF'1234'6000, 0x0006'0000'0000'0000, 0, PTE_LEAF_RWX);
  expect_fault(model, ctx, request(0x00AB'CDEF'1234'6010, Access::Store, false, true), EXC_STORE_GUEST,
               0x0006'0000'0000'0010 >> 2, false, "misaligned G 256 TiB leaf");
}

// Release 1.0: Sv57 and Sv57x4 are Bare in the HYP build
void sv57_release_1_0() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  expect_true(!model.hyp_sv57, "Sv57 guests off by default");

  const int g_space = builder.new_space(Mode::Sv57x4);
  const int vs_space = builder.new_space(Mode::Sv57, g_space, 0x2'0000'0000);
  const int g48 = builder.new_space(Mode::Sv48x4);
  const int vs48 = builder.new_space(Mode::Sv48, g48, 0x3'0000'0000);
  builder.map(vs_space, 0x1000, 0x5000, 0, PTE_LEAF_RW);
  builder.map(g_space, 0x5000, 0x9000'5000, 0, kGuestLeaf);
  builder.map(vs48, 0x1000, 0x6000, 0, PTE_LEAF_RW);
  builder.map(g48, 0x1000, 0x9000'1000, 0, kGuestLeaf);
  builder.map(g48, 0x6000, 0x9000'6000, 0, kGuestLeaf);

  HartCtx both = guest_ctx(builder, vs_space, g_space);
  both.satp = both.vsatp;
  expect_pa(model, both, request(0x1008, Access::Load), 0x1008, "release 1.0: satp Sv57 is Bare");
  expect_pa(model, both, request(0x1008, Access::Load, false, true), 0x1008, "release 1.0: Sv57 over Sv57x4 is Bare");
  HartCtx vs_only = both;
  vs_only.hgatp = builder.hgatp(g48, 3);
  expect_pa(model, vs_only, request(0x1008, Access::Load, false, true), 0x9000'1008,
            "release 1.0: vsatp Sv57 is Bare over Sv48x4");
  const int vs_host = builder.new_space(Mode::Sv48);
  builder.map(vs_host, 0x1000, 0x6000, 0, PTE_LEAF_RW);
  HartCtx g_only = guest_ctx(builder, vs_host, g_space);
  expect_pa(model, g_only, request(0x1008, Access::Load, false, true), 0x6008,
            "release 1.0: hgatp Sv57x4 is Bare under Sv48");
  model.hyp_sv57 = true;
  expect_pa(model, both, request(0x1008, Access::Load, false, true), 0x9000'5008, "release 1.1: Sv57 over Sv57x4");
}

// A change of paged mode under one ASID or VMID, told as a reuse
void sv57_mode_changes() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x400'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  model.hyp_sv57 = true;
  auto accepted = [&](const HartCtx& ctx, const XlateReq& req, const XlateRsp& rsp) {
    return model.check_response(0, ctx, req, rsp).ok;
  };
  XlateRsp store_fault;
  store_fault.fault = true;
  store_fault.cause = EXC_STORE_PAGE;

  // satp from Sv48 to Sv57 under ASID 5
  const int sv48 = builder.new_space(Mode::Sv48);
  const int sv57 = builder.new_space(Mode::Sv57);
  builder.map(sv48, 0x4000'5000, 0x9000'0000, 0, PTE_LEAF_RW);
  builder.map(sv57, 0x4000'5000, 0xA000'0000, 0, PTE_LEAF_RW);
  builder.map(sv48, 0x4000'6000, 0x9000'1000, 0, PTE_V | PTE_R | PTE_A | PTE_D);
  builder.map(sv57, 0x4000'6000, 0xA000'1000, 0, PTE_LEAF_RW);
  builder.map(sv57, 0x4000'7000, 0xA000'2000, 0, PTE_LEAF_RW);
  builder.map(sv48, 0x4000'8000, 0x9000'3000, 0, PTE_V | PTE_R | PTE_W | PTE_A);
  builder.map(sv57, 0x4000'8000, 0xA000'3000, 0, PTE_LEAF_RW);
  builder.map(sv57, 0x0010'0000'4000'5000, 0xA100'0000, 0, PTE_LEAF_RW);
  builder.take_journal();
  HartCtx old_ctx;
  old_ctx.satp = builder.satp(sv48, 5);
  HartCtx new_ctx;
  new_ctx.satp = builder.satp(sv57, 5);

  const XlateReq load = request(0x4000'5010, Access::Load);
  expect_true(!accepted(new_ctx, load, pa_rsp(0x9000'0010)), "mode change: Sv48 entry refused unless told");
  model.note_context_reuse(Register::Satp, old_ctx.satp, new_ctx.satp);
  expect_true(accepted(new_ctx, load, pa_rsp(0x9000'0010)), "mode change: Sv48 entry under Sv57");
  expect_true(accepted(new_ctx, load, pa_rsp(0xA000'0010)), "mode change: Sv57 walk");
  store_fault.tval = 0x4000'6000;
  expect_true(accepted(new_ctx, request(0x4000'6000, Access::Store), store_fault),
              "mode change: fault from the permissions of an Sv48 entry");
  store_fault.tval = 0x4000'7000;
  expect_true(!accepted(new_ctx, request(0x4000'7000, Access::Store), store_fault),
              "mode change: an invalid Sv48 PTE gives no fault under Sv57");
  store_fault.tval = 0x4000'8000;
  expect_true(!accepted(new_ctx, request(0x4000'8000, Access::Store), store_fault),
              "mode change: a store to a clean Sv48 entry is walked again");
  const uint64_t wide = 0x0010'0000'4000'5000;
  XlateRsp range_fault;
  range_fault.fault = true;
  range_fault.cause = EXC_LOAD_PAGE;
  range_fault.tval = wide;
  expect_true(!model.walk(old_ctx, request(wide, Access::Load)).steps.size() &&
                  !accepted(new_ctx, request(wide, Access::Load), range_fault) &&
                  accepted(new_ctx, request(wide, Access::Load), pa_rsp(0xA100'0000)),
              "mode change: an address out of the Sv48 range takes the Sv57 answer only");
  Action asid = make_action(SdKind::Asid, false, 0, 0, 0);
  asid.asid = 5;
  shoot(model, 1, asid);
  expect_true(!accepted(new_ctx, load, pa_rsp(0x9000'0010)), "mode change: Sv48 entry gone after the ASID action");

  // vsatp from Bare to Sv57 needs no fence: no entry of the Bare mode answers
  const int g57 = builder.new_space(Mode::Sv57x4);
  const int vs57 = builder.new_space(Mode::Sv57, g57, 0x2'0000'0000);
  builder.map(vs57, 0x4000'5000, 0x6000'0000, 0, PTE_LEAF_RW);
  builder.map(g57, 0x6000'0000, 0xB000'0000, 0, kGuestLeaf);
  builder.map(g57, 0x4000'5000, 0xB100'0000, 0, kGuestLeaf);
  builder.take_journal();
  HartCtx bare_guest;
  bare_guest.hgatp = builder.hgatp(g57, 3);
  bare_guest.vsatp = uint64_t{5} << 44;
  HartCtx paged_guest = bare_guest;
  paged_guest.vsatp = builder.satp(vs57, 5);
  const XlateReq guest_load = request(0x4000'5010, Access::Load, false, true);
  model.note_context_reuse(Register::Vsatp, bare_guest.vsatp, paged_guest.vsatp, 3);
  expect_true(accepted(paged_guest, guest_load, pa_rsp(0xB000'0010)) &&
                  !accepted(paged_guest, guest_load, pa_rsp(0xB100'0010)),
              "mode change: a vsatp Bare entry never answers under Sv57");

  // hgatp from Sv48x4 to Sv57x4 under VMID 3
  const int g48 = builder.new_space(Mode::Sv48x4);
  const int vs_moved = builder.copy_guest_space(vs57, g48);
  builder.map(g48, 0x6000'0000, 0xC000'0000, 0, kGuestLeaf);
  builder.take_journal();
  HartCtx g_old = paged_guest;
  g_old.hgatp = builder.hgatp(g48, 3);
  g_old.vsatp = builder.satp(vs_moved, 5);
  model.note_context_reuse(Register::Hgatp, g_old.hgatp, paged_guest.hgatp);
  expect_true(accepted(paged_guest, guest_load, pa_rsp(0xC000'0010)), "mode change: Sv48x4 entry under Sv57x4");
  shoot(model, 1, make_action(SdKind::Vmid, false, 3, 0, 0));
  expect_true(!accepted(paged_guest, guest_load, pa_rsp(0xC000'0010)),
              "mode change: Sv48x4 entry gone after the VMID action");
}

// Random Sv57 over Sv57x4 tables with leaves of every size
void sv57_random() {
  SparseMem mem;
  PtBuilder builder(mem, 0x8000'0000, 0x1000'0000);
  PtModel model(mem, Build::Hyp, 4, 0);
  model.hyp_sv57 = true;
  const int g_space = builder.new_space(Mode::Sv57x4);
  const int vs_space = builder.new_space(Mode::Sv57, g_space, 0x1'0000'0000);
  HartCtx ctx = guest_ctx(builder, vs_space, g_space);
  ctx.vsum = true;

  RandomFill guest;
  guest.va_base = 0xFF80'0000'0000'0000;
  guest.va_span = uint64_t{1} << 52;
  guest.pa_base = 0x0040'0000'0000'0000;
  guest.pa_span = uint64_t{1} << 50;
  guest.max_level = 4;
  guest.bad_percent = 15;
  guest.user_percent = 0;
  guest.clear_ad = true;
  const std::vector<RandomProbe> probes = builder.random_fill(vs_space, 21, guest);

  // Guest memory in 256 TiB pages, the first split into random smaller
  // pages, and a few VS table pages given bad G-stage leaves
  for (uint64_t offset = 0; offset < guest.pa_span; offset += uint64_t{1} << 48) {
    builder.map(g_space, guest.pa_base + offset, 0x0010'0000'0000'0000 + offset, 4, kGuestLeaf);
  }
  RandomFill host;
  host.mappings = 32;
  host.va_base = guest.pa_base;
  host.va_span = uint64_t{1} << 48;
  host.pa_base = 0x0010'0000'0000'0000;
  host.pa_span = uint64_t{1} << 50;
  host.max_level = 4;
  host.user_percent = 100;
  host.bad_percent = 20;
  builder.random_fill(g_space, 22, host);
  RandomFill tables = host;
  tables.mappings = 4;
  tables.va_base = 0x1'0000'0000;
  tables.va_span = 0x10000;
  tables.max_level = 0;
  tables.bad_percent = 100;
  builder.random_fill(g_space, 23, tables);

  unsigned kinds[4] = {0, 0, 0, 0};
  unsigned implicit = 0;
  unsigned most_reads = 0;
  unsigned most_reads_updating = 0;
  bool tval_ok = true;
  for (const RandomProbe& probe : probes) {
    for (int pass = 0; pass < 6; ++pass) {
      HartCtx each = ctx;
      each.hadue = pass >= 3;
      each.adue = pass >= 3;
      const WalkResult walk = model.walk(each, request(probe.va, static_cast<Access>(pass % 3), false, true));
      const uint8_t cause = walk.rsp.cause;
      kinds[!walk.rsp.fault ? 0 : cause >= 20 ? 2 : cause >= 12 ? 1 : 3] += 1;
      implicit += walk.rsp.implicit ? 1 : 0;
      unsigned& reads = walk.updates.empty() ? most_reads : most_reads_updating;
      reads = std::max(reads, static_cast<unsigned>(walk.steps.size()));
      tval_ok = tval_ok && (!walk.rsp.fault || walk.rsp.tval == probe.va) &&
                (walk.rsp.cause < 20 || walk.rsp.implicit || walk.rsp.tval2 == walk.gpa >> 2);
    }
  }
  // A VS-stage A or D update translates its PTE's address again as a store,
  // which reads up to five more G-stage PTEs
  expect_true(kinds[0] > 20 && kinds[1] > 20 && kinds[2] > 20 && kinds[3] == 0 && implicit > 0 && most_reads <= 35 &&
                  most_reads_updating <= 40 && tval_ok,
              "random Sv57 over Sv57x4 tables",
              std::to_string(kinds[0]) + " translations " + std::to_string(kinds[1]) + " page " +
                  std::to_string(kinds[2]) + " guest (" + std::to_string(implicit) + " implicit) " +
                  std::to_string(most_reads) + " reads at most, " + std::to_string(most_reads_updating) +
                  " with updates");
}

}  // namespace

int main() {
  single_stage();
  native_build();
  two_stage();
  scoreboard();
  guest_coverage();
  offline_and_random();
  random_two_stage();
  remap_random();
  shadow_gpa();
  shadow_tag_width();
  scoreboard_tag_width();
  context_reuse();
  earlier_context();
  sv57_combinations();
  sv57_ranges();
  sv57_levels();
  sv57_largest_pages();
  sv57_release_1_0();
  sv57_mode_changes();
  sv57_random();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
