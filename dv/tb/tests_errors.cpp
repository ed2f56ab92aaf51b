// =============================================================================
// tests_errors.cpp : parity errors, multiple hits and the error log
// =============================================================================

#include <algorithm>
#include <vector>

#include "tb_access.h"
#include "tb_bits.h"
#include "tb_test.h"
#include "tb_world.h"

using namespace tb;
using model::Mode;

namespace {

// =============================================================================
// Error log
// =============================================================================

constexpr int kKindL1Parity   = 1;
constexpr int kKindL1MultiHit = 2;
constexpr int kKindL2Parity   = 3;
constexpr int kKindL2MultiHit = 9;

constexpr int kLogDepth = 16;

uint64_t log_entry(int kind, int hart, uint64_t detail) {
  return uint64_t(kind) << 60 | uint64_t(hart) << 56 | detail;
}

uint64_t l1_detail(int port, int entry) { return uint64_t(port == kDtlb) | uint64_t(entry) << 8; }

uint64_t l2_detail(bool superpage, int set, int way) {
  return uint64_t(superpage) | uint64_t(set) << 8 | uint64_t(way) << 16;
}

uint32_t log_status(World& world) {
  const ApbResult status = world.env.apb().read(kRegErrStatus);
  if (status.error) world.env.fail("ERR_STATUS read refused");
  return status.data;
}

uint64_t pop_entry(World& world) {
  const ApbResult low = world.env.apb().read(kRegErrLo);
  const ApbResult high = world.env.apb().read(kRegErrHi);
  return uint64_t(high.data) << 32 | low.data;
}

// Waits for the log to hold an entry, then pops it and compares every bit
void expect_entry(World& world, uint64_t expected, const std::string& what) {
  Env& env = world.env;
  uint32_t status = log_status(world);
  for (int poll = 0; poll < 40 && (status & 0x1F) == 0; ++poll) status = log_status(world);
  if ((status & 0x1F) == 0) env.fail(format("%s: error log empty, expected 0x%016llx", what.c_str(),
                                            (unsigned long long)expected));
  if (!(status >> 16 & 1)) env.fail(format("%s: ERR_STATUS 0x%08x with entries but no irq", what.c_str(), status));
  if (!env.dut().irq_o) env.fail(format("%s: irq_o low with a non-empty error log", what.c_str()));
  const uint64_t entry = pop_entry(world);
  if (entry != expected) {
    env.fail(format("%s: error log entry 0x%016llx, expected 0x%016llx", what.c_str(), (unsigned long long)entry,
                    (unsigned long long)expected));
  }
}

void expect_log_empty(World& world, const std::string& what) {
  Env& env = world.env;
  const uint32_t status = log_status(world);
  if ((status & 0x1F) != 0 || (status >> 16 & 1)) {
    env.fail(format("%s: ERR_STATUS 0x%08x, expected an empty log", what.c_str(), status));
  }
  if (env.dut().irq_o) env.fail(format("%s: irq_o high with an empty error log", what.c_str()));
}

// Errors reported by the arrays, as counted by ARRAY_ERROR for the cluster and
// for each hart of the test, whether or not the log had room for them
struct ErrorCounts {
  World& world;
  std::vector<int> harts;
  uint64_t total = 0;
  std::vector<uint64_t> per_hart;

  ErrorCounts(World& owner, const std::vector<int>& tested) : world(owner), harts(tested), per_hart(tested.size()) {
    world.select_counter(0, cnt_select(kEvArrayError, 0, true));
    for (size_t index = 0; index < harts.size(); ++index) {
      world.select_counter(int(index) + 1, cnt_select(kEvArrayError, harts[index]));
    }
    world.env.run(kCounterLatency + 2);
    if (world.env.apb().write(kRegCntCtrl, kCntClear).error) world.env.fail("CNT_CTRL write refused");
  }

  void add(int hart) {
    ++total;
    for (size_t index = 0; index < harts.size(); ++index) per_hart[index] += harts[index] == hart;
  }

  void check(const std::string& what) {
    world.env.run(kCounterLatency + 2);
    const uint64_t seen = world.read_counter(0);
    if (seen != total) {
      world.env.fail(format("%s: ARRAY_ERROR of the cluster reads %llu, expected %llu", what.c_str(),
                            (unsigned long long)seen, (unsigned long long)total));
    }
    for (size_t index = 0; index < harts.size(); ++index) {
      const uint64_t hart_seen = world.read_counter(int(index) + 1);
      if (hart_seen != per_hart[index]) {
        world.env.fail(format("%s: ARRAY_ERROR of hart %d reads %llu, expected %llu", what.c_str(), harts[index],
                              (unsigned long long)hart_seen, (unsigned long long)per_hart[index]));
      }
    }
  }
};

// =============================================================================
// Pages and arrays
// =============================================================================

constexpr uint64_t kVaBase = 0x4000'0000;
constexpr uint64_t kPaBase = 0x9000'0000;

struct Scene {
  World& world;
  int space = 0;
  uint64_t satp = 0;

  explicit Scene(World& owner) : world(owner) {
    space = world.builder.new_space(Mode::Sv39);
    satp = world.builder.satp(space, 1);
  }

  uint64_t map(uint64_t va, uint64_t pa, int level = 0, uint64_t flags = 0) {
    world.builder.map(space, va, pa, level, model::PTE_LEAF_RWX | flags);
    return va;
  }

  void finish() {
    world.builder.take_journal();
    for (int hart = 0; hart < kNumHarts; ++hart) world.env.csr[hart].satp = satp;
  }
};

XlateReq request(uint64_t va, int port) {
  XlateReq req;
  req.va = va;
  req.access = port == kItlb ? kFetch : kLoad;
  return req;
}

int l1_entries(int port) { return port == kItlb ? 32 : 48; }

// The one valid L1 entry holding the 4 KiB page of va, -1 for none
int find_l1(World& world, int hart, int port, uint64_t va) {
  const EntryLayout layout(world.build);
  const Signal valid(l1_path(hart, port, "valid_q"));
  const uint64_t vpn = (va >> 12) & mask_of(layout.vpn_width);
  int found = -1;
  for (int index = 0; index < l1_entries(port); ++index) {
    if (!valid.bit(index)) continue;
    const Signal entry(l1_path(hart, port, format("entry_q[%d]", index)));
    if (entry.field(layout.l1_vpn(), layout.vpn_width) != vpn) continue;
    if (found >= 0) {
      world.env.fail(format("hart %d %s entries %d and %d both hold page 0x%llx", hart, port == kItlb ? "ITLB" : "DTLB",
                            found, index, (unsigned long long)va));
    }
    found = index;
  }
  return found;
}

uint64_t l1_ppn(World& world, int hart, int port, int index) {
  const EntryLayout layout(world.build);
  return Signal(l1_path(hart, port, format("entry_q[%d]", index))).field(layout.l1_ppn(), 44);
}

void flip_l1_parity(int hart, int port, int index) {
  const Signal element(l1_path(hart, port, format("parity_q[%d]", index)), false);
  if (element.found()) {
    element.flip(0);
  } else {
    Signal(l1_path(hart, port, "parity_q")).flip(index);
  }
}

void clear_l1(int hart, int port) {
  const Signal valid(l1_path(hart, port, "valid_q"));
  valid.write(std::vector<uint32_t>((valid.width() + 31) / 32, 0));
}

// Way of the L2 array whose RAM word holds the page of va mapped to pa
struct L2Slot {
  bool superpage = false;
  int set = 0;
  int way = -1;
};

L2Slot find_l2(World& world, int hart, uint64_t va, uint64_t pa, bool superpage) {
  const EntryLayout layout(world.build);
  L2Slot slot;
  slot.superpage = superpage;
  slot.set = superpage ? int(va >> 21 & 63) : int(va >> 12 & 255);
  // Superpage entries keep fewer tag bits, so the ones below the 2 MiB set are skipped
  const int tag_skip = superpage ? 7 : 0;
  const uint64_t tag = (va >> 20) & mask_of(layout.l2_tag_width());
  const int ppn_skip = superpage ? 9 : 0;
  for (int way = 0; way < (superpage ? 3 : 8); ++way) {
    const Signal word(l2_way_path(hart, superpage, way, slot.set));
    if (word.field(layout.l2_tag() + tag_skip, layout.l2_tag_width() - tag_skip) != tag >> tag_skip) continue;
    if (word.field(layout.l2_ppn() + ppn_skip, 44 - ppn_skip) != pa >> (12 + ppn_skip)) continue;
    if (slot.way >= 0) world.env.fail(format("L2 ways %d and %d both hold page 0x%llx", slot.way, way,
                                             (unsigned long long)va));
    slot.way = way;
  }
  if (slot.way < 0) world.env.fail(format("no L2 way of hart %d holds page 0x%llx", hart, (unsigned long long)va));
  return slot;
}

Signal l2_word(int hart, const L2Slot& slot) { return Signal(l2_way_path(hart, slot.superpage, slot.way, slot.set)); }

// A translation that must miss the L1: latency and AXI reads of the miss
struct Miss {
  uint64_t latency = 0;
  uint64_t reads = 0;
};

Miss translate_counting(World& world, int hart, int port, uint64_t va) {
  Miss miss;
  const uint64_t before = world.env.axi().reads_total;
  world.translate(hart, port, request(va, port), &miss.latency);
  miss.reads = world.env.axi().reads_total - before;
  return miss;
}

std::vector<int> test_harts() {
  std::vector<int> harts = {0, 1, kNumHarts - 1};
  harts.erase(std::unique(harts.begin(), harts.end()), harts.end());
  return harts;
}

}  // namespace

// =============================================================================
// L1 parity: a flipped PPN bit and a flipped parity bit, ITLB and DTLB
// =============================================================================

TB_TEST(err_l1_parity) {
  World& world = World::create(env);
  Scene scene(world);
  std::vector<uint64_t> pages;
  for (int page = 0; page < 4; ++page) pages.push_back(scene.map(kVaBase + 0x1000 * page, kPaBase + 0x1000 * page));
  scene.finish();
  ErrorCounts counts(world, test_harts());

  for (int hart : test_harts()) {
    for (int port = 0; port < 2; ++port) {
      const char* name = port == kItlb ? "ITLB" : "DTLB";
      for (uint64_t va : pages) world.translate(hart, port, request(va, port));

      for (int fault = 0; fault < 2; ++fault) {
        const uint64_t va = pages[1 + fault];
        const std::string what = format("hart %d %s %s", hart, name, fault == 0 ? "PPN bit" : "parity bit");
        const int index = find_l1(world, hart, port, va);
        if (index < 0) env.fail(format("%s: no entry holds page 0x%llx after its fill", what.c_str(),
                                       (unsigned long long)va));
        if (fault == 0) {
          Signal(l1_path(hart, port, format("entry_q[%d]", index))).flip(EntryLayout(world.build).l1_ppn() + 3);
        } else {
          flip_l1_parity(hart, port, index);
        }

        // The lookup misses and the L2 answers
        const Miss miss = translate_counting(world, hart, port, va);
        if (miss.latency != 8) {
          env.fail(format("%s: lookup answered in %llu cycles, expected an L2 hit in 8", what.c_str(),
                          (unsigned long long)miss.latency));
        }
        expect_entry(world, log_entry(kKindL1Parity, hart, l1_detail(port, index)), what);
        expect_log_empty(world, what);
        counts.add(hart);
        counts.check(what);

        // The entry is refilled with the right translation and hits
        const int refill = find_l1(world, hart, port, va);
        if (refill < 0) env.fail(format("%s: page not refilled", what.c_str()));
        if (l1_ppn(world, hart, port, refill) != (kPaBase + (va - kVaBase)) >> 12) {
          env.fail(format("%s: refilled entry %d holds a wrong PPN", what.c_str(), refill));
        }
        uint64_t latency = 0;
        world.translate(hart, port, request(va, port), &latency);
        if (latency != 2) env.fail(format("%s: second lookup took %llu cycles, expected an L1 hit", what.c_str(),
                                          (unsigned long long)latency));
      }
    }
  }
  expect_log_empty(world, "end");
}

// =============================================================================
// L2 parity: tag half, data half, 4 KiB and superpage arrays
// =============================================================================

TB_TEST(err_l2_parity) {
  World& world = World::create(env);
  Scene scene(world);
  const EntryLayout layout(world.build);

  // A global page for the tag flip, so that its ASID bits do not take part in the match
  struct Case {
    const char* name;
    uint64_t va;
    uint64_t pa;
    bool superpage;
    int bit;
  };
  const std::vector<Case> cases = {
      {"tag half", scene.map(kVaBase + 0x5000, kPaBase + 0x5000, 0, model::PTE_G), kPaBase + 0x5000, false,
       layout.l2_asid()},
      {"data half", scene.map(kVaBase + 0x6000, kPaBase + 0x6000), kPaBase + 0x6000, false, layout.l2_ppn() + 2},
      {"superpage data half", scene.map(0x6000'0000, 0xA000'0000, 1), 0xA000'0000, true, layout.l2_ppn() + 12},
      {"superpage tag parity", scene.map(0x6040'0000, 0xA040'0000, 1), 0xA040'0000, true, 0},
  };
  scene.finish();
  ErrorCounts counts(world, test_harts());

  for (int hart : test_harts()) {
    for (const Case& item : cases) world.translate(hart, kItlb, request(item.va, kItlb));

    for (const Case& item : cases) {
      const std::string what = format("hart %d L2 %s", hart, item.name);
      const L2Slot slot = find_l2(world, hart, item.va, item.pa, item.superpage);
      l2_word(hart, slot).flip(item.bit);

      // The DTLB misses, the L2 lookup finds the error and walks
      const Miss miss = translate_counting(world, hart, kDtlb, item.va + 0x18);
      if (miss.reads == 0) env.fail(format("%s: lookup answered without a walk", what.c_str()));
      expect_entry(world, log_entry(kKindL2Parity, hart, l2_detail(slot.superpage, slot.set, slot.way)), what);
      expect_log_empty(world, what);
      counts.add(hart);
      counts.check(what);

      // The walk refilled the L2: an L1 miss now hits it
      clear_l1(hart, kDtlb);
      const Miss again = translate_counting(world, hart, kDtlb, item.va + 0x20);
      if (again.reads != 0 || again.latency != 8) {
        env.fail(format("%s: lookup after the refill took %llu cycles and %llu reads, expected an L2 hit",
                        what.c_str(), (unsigned long long)again.latency, (unsigned long long)again.reads));
      }
    }
  }
  expect_log_empty(world, "end");
}

// =============================================================================
// L2 parity found by a shootdown's probe and sweep
// =============================================================================

TB_TEST(err_purge_parity) {
  World& world = World::create(env);
  Scene scene(world);
  const EntryLayout layout(world.build);
  const uint64_t probed = scene.map(kVaBase + 0x3000, kPaBase + 0x3000);
  const uint64_t neighbour = scene.map(kVaBase + 0x10'3000, kPaBase + 0x10'3000);
  const uint64_t swept = scene.map(kVaBase + 0x9000, kPaBase + 0x9000);
  scene.finish();
  ErrorCounts counts(world, test_harts());

  for (int hart : test_harts()) {
    for (uint64_t va : {probed, neighbour, swept}) world.translate(hart, kItlb, request(va, kItlb));

    // An ADDR action for another page of the same set reads the flipped way
    {
      const std::string what = format("hart %d probe", hart);
      const L2Slot slot = find_l2(world, hart, probed, kPaBase + 0x3000, false);
      l2_word(hart, slot).flip(layout.l2_ppn() + 5);
      const RingResult ring = world.ring(hart, World::local_targets(1u << hart), {World::addr_action(neighbour, 1)});
      world.wait_complete(ring.index);
      expect_entry(world, log_entry(kKindL2Parity, hart, l2_detail(false, slot.set, slot.way)), what);
      expect_log_empty(world, what);
      counts.add(hart);
      const Miss miss = translate_counting(world, hart, kDtlb, probed);
      if (miss.reads == 0) env.fail(format("%s: the flipped entry still hits after the probe", what.c_str()));
      expect_log_empty(world, what + " lookup");
      counts.check(what);
    }

    // An ASID action of another ASID sweeps every set and covers nothing here
    {
      const std::string what = format("hart %d sweep", hart);
      const L2Slot slot = find_l2(world, hart, swept, kPaBase + 0x9000, false);
      l2_word(hart, slot).flip(layout.l2_tag() + 3);
      const RingResult ring = world.ring(hart, World::local_targets(1u << hart), {World::asid_action(7)});
      world.wait_complete(ring.index);
      expect_entry(world, log_entry(kKindL2Parity, hart, l2_detail(false, slot.set, slot.way)), what);
      expect_log_empty(world, what);
      counts.add(hart);
      const Miss miss = translate_counting(world, hart, kDtlb, swept);
      if (miss.reads == 0) env.fail(format("%s: page answered without a walk", what.c_str()));
      expect_log_empty(world, what + " lookup");
      counts.check(what);
    }
  }
}

// =============================================================================
// Two hits in one L2 lookup
// =============================================================================

TB_TEST(err_l2_multi_hit) {
  World& world = World::create(env);
  Scene scene(world);

  // Two pages of one 4 KiB set; the RAM word of the first is copied over the second
  const uint64_t first = scene.map(kVaBase + 0x7000, kPaBase + 0x7000);
  const uint64_t second = scene.map(kVaBase + 0x20'7000, kPaBase + 0x20'7000);
  scene.finish();
  ErrorCounts counts(world, test_harts());

  for (int hart : test_harts()) {
    const std::string what = format("hart %d", hart);
    for (uint64_t va : {first, second}) world.translate(hart, kItlb, request(va, kItlb));
    const L2Slot kept = find_l2(world, hart, first, kPaBase + 0x7000, false);
    const L2Slot copy = find_l2(world, hart, second, kPaBase + 0x20'7000, false);
    l2_word(hart, copy).write(l2_word(hart, kept).read());

    const Miss miss = translate_counting(world, hart, kDtlb, first);
    if (miss.reads == 0) env.fail(format("%s: doubly hit lookup answered without a walk", what.c_str()));
    const L2Slot low = kept.way < copy.way ? kept : copy;
    const L2Slot high = kept.way < copy.way ? copy : kept;
    const uint64_t detail = l2_detail(false, low.set, low.way) | l2_detail(false, high.set, high.way) << 32;
    expect_entry(world, log_entry(kKindL2MultiHit, hart, detail), what);
    expect_log_empty(world, what);
    counts.add(hart);
    counts.check(what);

    // Both ways were cleared: the first page was refilled, the second walks
    clear_l1(hart, kDtlb);
    const Miss again = translate_counting(world, hart, kDtlb, first);
    if (again.reads != 0) env.fail(format("%s: refilled page walked again", what.c_str()));
    const Miss other = translate_counting(world, hart, kDtlb, second);
    if (other.reads == 0) env.fail(format("%s: overwritten page answered without a walk", what.c_str()));
    expect_log_empty(world, what + " after the refill");
  }
}

// =============================================================================
// Two hits and a parity error in one L2 lookup
// =============================================================================

TB_TEST(err_l2_multi_hit_parity) {
  World& world = World::create(env);
  Scene scene(world);
  const EntryLayout layout(world.build);
  const uint64_t first = scene.map(kVaBase + 0x7000, kPaBase + 0x7000);
  const uint64_t second = scene.map(kVaBase + 0x20'7000, kPaBase + 0x20'7000);
  scene.finish();
  ErrorCounts counts(world, test_harts());

  // The planted copy also has a flipped PPN bit: the parity error is reported
  for (int hart : test_harts()) {
    const std::string what = format("hart %d", hart);
    for (uint64_t va : {first, second}) world.translate(hart, kItlb, request(va, kItlb));
    const L2Slot kept = find_l2(world, hart, first, kPaBase + 0x7000, false);
    const L2Slot copy = find_l2(world, hart, second, kPaBase + 0x20'7000, false);
    std::vector<uint32_t> word = l2_word(hart, kept).read();
    set_words_field(word, layout.l2_ppn() + 1, 1, !words_field(word, layout.l2_ppn() + 1, 1));
    l2_word(hart, copy).write(word);

    const Miss miss = translate_counting(world, hart, kDtlb, first);
    expect_entry(world, log_entry(kKindL2Parity, hart, l2_detail(false, copy.set, copy.way)), what);
    expect_log_empty(world, what);
    counts.add(hart);
    counts.check(what);
    if (miss.reads == 0) {
      env.fail(format("%s: lookup with a parity error in a hit way answered in %llu cycles without a walk",
                      what.c_str(), (unsigned long long)miss.latency));
    }
  }
}

// =============================================================================
// Two hits in one L2 lookup across the 4 KiB and superpage arrays
// =============================================================================

namespace {

// Writes a field of an L2 RAM word and keeps its parity good. The parity also
// covers flop fields outside the word, so each parity bit is flipped by the
// parity of the bits that change rather than computed again.
void set_l2_field(const EntryLayout& layout, std::vector<uint32_t>& word, int lsb, int width, uint64_t value) {
  const uint64_t changed = words_field(word, lsb, width) ^ value;
  const int parity_bit = lsb >= layout.l2_vs_bare() ? 0 : 1;
  set_words_field(word, lsb, width, value);
  if (__builtin_parityll(changed)) set_words_field(word, parity_bit, 1, !words_field(word, parity_bit, 1));
}

}  // namespace

TB_TEST(err_l2_multi_hit_arrays) {
  World& world = World::create(env);
  Scene scene(world);
  const EntryLayout layout(world.build);

  // A 4 KiB page and a 2 MiB page of the same 2 MiB set; the 2 MiB entry is
  // retagged to cover the 4 KiB page, with its parity made good
  const uint64_t small = scene.map(kVaBase + 0x3000, kPaBase + 0x3000);
  const uint64_t big = scene.map(0x6000'0000, 0xA000'0000, 1);
  scene.finish();
  ErrorCounts counts(world, test_harts());

  for (int hart : test_harts()) {
    const std::string what = format("hart %d", hart);
    for (uint64_t va : {small, big}) world.translate(hart, kItlb, request(va, kItlb));
    const L2Slot first = find_l2(world, hart, small, kPaBase + 0x3000, false);
    const L2Slot second = find_l2(world, hart, big, 0xA000'0000, true);
    if (second.set != int(small >> 21 & 63)) env.fail("the pages do not share a 2 MiB set");
    const Signal ram = l2_word(hart, second);
    std::vector<uint32_t> word = ram.read();
    const int skip = 7;
    set_l2_field(layout, word, layout.l2_tag() + skip, layout.l2_tag_width() - skip, small >> (20 + skip));
    ram.write(word);

    const Miss miss = translate_counting(world, hart, kDtlb, small);
    if (miss.reads == 0) env.fail(format("%s: doubly hit lookup answered without a walk", what.c_str()));
    const uint64_t detail = l2_detail(false, first.set, first.way) | l2_detail(true, second.set, second.way) << 32;
    expect_entry(world, log_entry(kKindL2MultiHit, hart, detail), what);
    expect_log_empty(world, what);
    counts.add(hart);
    counts.check(what);

    // Both were cleared: the 4 KiB page refilled, the 2 MiB page walks again
    clear_l1(hart, kDtlb);
    const Miss again = translate_counting(world, hart, kDtlb, small);
    if (again.reads != 0) env.fail(format("%s: refilled page walked again", what.c_str()));
    const Miss other = translate_counting(world, hart, kDtlb, big);
    if (other.reads == 0) env.fail(format("%s: retagged 2 MiB entry still hit", what.c_str()));
    expect_log_empty(world, what + " after the refill");
  }
}

// =============================================================================
// Two hits in one L1 lookup
// =============================================================================

TB_TEST(err_l1_multi_hit) {
  World& world = World::create(env);
  Scene scene(world);
  const uint64_t first = scene.map(kVaBase + 0x2000, kPaBase + 0x2000);
  const uint64_t second = scene.map(kVaBase + 0x3000, kPaBase + 0x3000);
  scene.finish();
  ErrorCounts counts(world, test_harts());

  for (int hart : test_harts()) {
    for (int port = 0; port < 2; ++port) {
      const std::string what = format("hart %d %s", hart, port == kItlb ? "ITLB" : "DTLB");
      for (uint64_t va : {first, second}) world.translate(hart, port, request(va, port));

      // The second page's entry becomes a copy of the first, parity included
      const int kept = find_l1(world, hart, port, first);
      const int copy = find_l1(world, hart, port, second);
      Signal(l1_path(hart, port, format("entry_q[%d]", copy)))
          .write(Signal(l1_path(hart, port, format("entry_q[%d]", kept))).read());
      const Signal kept_parity(l1_path(hart, port, format("parity_q[%d]", kept)), false);
      if (kept_parity.found()) {
        Signal(l1_path(hart, port, format("parity_q[%d]", copy))).write(kept_parity.read());
      } else {
        const Signal parity(l1_path(hart, port, "parity_q"));
        parity.set_field(copy, 1, parity.field(kept, 1));
      }

      // The lookup misses, the L2 answers, and both entries are gone
      const Miss miss = translate_counting(world, hart, port, first);
      if (miss.latency != 8) {
        env.fail(format("%s: doubly hit lookup answered in %llu cycles, expected an L2 hit in 8", what.c_str(),
                        (unsigned long long)miss.latency));
      }
      const uint32_t status = log_status(world);
      if ((status & 0x1F) != 1) env.fail(format("%s: ERR_STATUS 0x%08x, expected one entry", what.c_str(), status));
      const uint64_t entry = pop_entry(world);
      const int logged = int(entry >> 8 & 0xFF);
      if ((entry & ~uint64_t{0xFF00}) != log_entry(kKindL1MultiHit, hart, l1_detail(port, 0)) ||
          (logged != kept && logged != copy)) {
        env.fail(format("%s: error log entry 0x%016llx, expected kind 2 naming entry %d or %d", what.c_str(),
                        (unsigned long long)entry, kept, copy));
      }
      expect_log_empty(world, what);
      counts.add(hart);
      counts.check(what);
      const Signal valid(l1_path(hart, port, "valid_q"));
      for (int index : {kept, copy}) {
        if (valid.bit(index) && l1_ppn(world, hart, port, index) != (kPaBase + 0x2000) >> 12) {
          env.fail(format("%s: entry %d still valid with a wrong translation", what.c_str(), index));
        }
      }
      if (find_l1(world, hart, port, first) < 0) env.fail(format("%s: first page not refilled", what.c_str()));
      const Miss other = translate_counting(world, hart, port, second);
      if (other.latency != 8) env.fail(format("%s: the overwritten page did not miss to the L2", what.c_str()));
    }
  }
}

// =============================================================================
// Two hits and a parity error in one L1 lookup
// =============================================================================

TB_TEST(err_l1_multi_hit_parity) {
  World& world = World::create(env);
  Scene scene(world);
  const EntryLayout layout(world.build);
  const uint64_t first = scene.map(kVaBase + 0x2000, kPaBase + 0x2000);
  const uint64_t second = scene.map(kVaBase + 0x3000, kPaBase + 0x3000);
  scene.finish();
  ErrorCounts counts(world, test_harts());

  // The copy has a flipped PPN bit and the parity of the original. The
  // specification gives no kind for this case in an L1, so 1 and 2 are taken.
  for (int hart : test_harts()) {
    for (int port = 0; port < 2; ++port) {
      const std::string what = format("hart %d %s", hart, port == kItlb ? "ITLB" : "DTLB");
      for (uint64_t va : {first, second}) world.translate(hart, port, request(va, port));
      const int kept = find_l1(world, hart, port, first);
      const int copy = find_l1(world, hart, port, second);
      std::vector<uint32_t> word = Signal(l1_path(hart, port, format("entry_q[%d]", kept))).read();
      set_words_field(word, layout.l1_ppn() + 1, 1, !words_field(word, layout.l1_ppn() + 1, 1));
      Signal(l1_path(hart, port, format("entry_q[%d]", copy))).write(word);
      const Signal kept_parity(l1_path(hart, port, format("parity_q[%d]", kept)), false);
      if (kept_parity.found()) {
        Signal(l1_path(hart, port, format("parity_q[%d]", copy))).write(kept_parity.read());
      } else {
        const Signal parity(l1_path(hart, port, "parity_q"));
        parity.set_field(copy, 1, parity.field(kept, 1));
      }

      const Miss miss = translate_counting(world, hart, port, first);
      const uint32_t status = log_status(world);
      const uint64_t entry = pop_entry(world);
      const int kind = int(entry >> 60);
      if ((status & 0x1F) != 1 || (kind != kKindL1Parity && kind != kKindL1MultiHit) ||
          (entry & ~uint64_t{0xF00000000000FF00}) != log_entry(0, hart, l1_detail(port, 0))) {
        env.fail(format("%s: ERR_STATUS 0x%08x and entry 0x%016llx, expected one entry of kind 1 or 2", what.c_str(),
                        status, (unsigned long long)entry));
      }
      expect_log_empty(world, what);
      counts.add(hart);
      counts.check(what);
      if (miss.latency != 8) {
        env.fail(format("%s: lookup with two hits and a parity error answered in %llu cycles, expected a miss",
                        what.c_str(), (unsigned long long)miss.latency));
      }
    }
  }
}

// =============================================================================
// More errors than the log holds
// =============================================================================

TB_TEST(err_log_overflow) {
  World& world = World::create(env);
  Scene scene(world);
  std::vector<uint64_t> pages;
  for (int page = 0; page < 8; ++page) pages.push_back(scene.map(kVaBase + 0x1000 * page, kPaBase + 0x1000 * page));
  scene.finish();

  std::vector<int> counted;
  for (int hart = 0; hart < std::min(kNumHarts, 4); ++hart) counted.push_back(hart);
  ErrorCounts counts(world, counted);

  // One parity error at a time, spread over harts and ports
  const int errors = kLogDepth + 4;
  std::vector<uint64_t> expected;
  int made = 0;
  for (int page = 0; made < errors; ++page) {
    for (int hart = 0; hart < std::min(kNumHarts, 4) && made < errors; ++hart) {
      for (int port = 0; port < 2 && made < errors; ++port) {
        const uint64_t va = pages[page % pages.size()];
        world.translate(hart, port, request(va, port));
        const int index = find_l1(world, hart, port, va);
        if (index < 0) env.fail(format("hart %d port %d: no entry for page 0x%llx", hart, port,
                                       (unsigned long long)va));
        flip_l1_parity(hart, port, index);
        world.translate(hart, port, request(va, port));
        expected.push_back(log_entry(kKindL1Parity, hart, l1_detail(port, index)));
        counts.add(hart);
        ++made;
      }
    }
  }
  counts.check("reports beyond the log");

  const uint32_t full = log_status(world);
  const uint32_t lost = errors - kLogDepth;
  if ((full & 0x1F) != uint32_t(kLogDepth) || (full >> 8 & 0xFF) != lost || !(full >> 16 & 1)) {
    env.fail(format("ERR_STATUS 0x%08x after %d errors, expected %d entries, %u lost and irq", full, errors,
                    kLogDepth, lost));
  }

  // The oldest entries are kept, and the interrupt holds until the last is read
  for (int index = 0; index < kLogDepth; ++index) {
    if (!env.dut().irq_o) env.fail(format("irq_o low with %d entries left", kLogDepth - index));
    const uint32_t status = log_status(world);
    if ((status & 0x1F) != uint32_t(kLogDepth - index)) {
      env.fail(format("ERR_STATUS 0x%08x, expected %d entries", status, kLogDepth - index));
    }
    const uint64_t entry = pop_entry(world);
    if (entry != expected[index]) {
      env.fail(format("log entry %d is 0x%016llx, expected 0x%016llx", index, (unsigned long long)entry,
                      (unsigned long long)expected[index]));
    }
  }
  env.run(2);
  if (env.dut().irq_o) env.fail("irq_o high after the log was read empty");
  const uint32_t empty = log_status(world);
  if (empty != lost << 8) env.fail(format("ERR_STATUS 0x%08x after reading the log, expected 0x%08x", empty, lost << 8));
  if (pop_entry(world) != 0) env.fail("ERR_LO and ERR_HI not zero with an empty log");

  // Clearing the lost count, then one more entry
  if (env.apb().write(kRegErrClear, 1).error) env.fail("ERR_CLEAR write refused");
  expect_log_empty(world, "after ERR_CLEAR");
  if (log_status(world) != 0) env.fail("lost count not cleared by ERR_CLEAR");
  const uint64_t va = pages[0];
  world.translate(0, kItlb, request(va, kItlb));
  const int index = find_l1(world, 0, kItlb, va);
  flip_l1_parity(0, kItlb, index);
  world.translate(0, kItlb, request(va, kItlb));
  expect_entry(world, log_entry(kKindL1Parity, 0, l1_detail(kItlb, index)), "entry after overflow");
  expect_log_empty(world, "end");
  counts.add(0);
  counts.check("end");
}

// =============================================================================
// Reports lost together in one cycle
// =============================================================================

TB_TEST(err_lost_same_cycle) {
  World& world = World::create(env);
  Scene scene(world);
  std::vector<uint64_t> pages;
  for (int page = 0; page < 8; ++page) pages.push_back(scene.map(kVaBase + 0x1000 * page, kPaBase + 0x1000 * page));
  scene.finish();
  const int harts = std::min(kNumHarts, 4);
  std::vector<int> counted;
  for (int hart = 0; hart < harts; ++hart) counted.push_back(hart);
  ErrorCounts counts(world, counted);

  // The log is filled one report at a time
  for (int made = 0; made < kLogDepth; ++made) {
    const int port = made % 2;
    const uint64_t va = pages[2 + made / 2 % 6];
    world.translate(0, port, request(va, port));
    const int index = find_l1(world, 0, port, va);
    if (index < 0) env.fail(format("port %d: no entry for page 0x%llx", port, (unsigned long long)va));
    flip_l1_parity(0, port, index);
    world.translate(0, port, request(va, port));
    counts.add(0);
  }
  const uint32_t full = log_status(world);
  if ((full & 0x1F) != uint32_t(kLogDepth) || (full >> 8 & 0xFF) != 0) {
    env.fail(format("ERR_STATUS 0x%08x, expected a full log and nothing lost", full));
  }

  // Two bad entries in each L1 of each hart, looked up back to back on every
  // port at once, so that reports of one hart are dropped in the same cycle
  for (int hart = 0; hart < harts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      for (int page = 0; page < 2; ++page) world.translate(hart, port, request(pages[page], port));
    }
  }
  for (int hart = 0; hart < harts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      for (int page = 0; page < 2; ++page) {
        const int index = find_l1(world, hart, port, pages[page]);
        if (index < 0) env.fail(format("hart %d port %d: no entry for page 0x%llx", hart, port,
                                       (unsigned long long)pages[page]));
        flip_l1_parity(hart, port, index);
      }
    }
  }
  for (int hart = 0; hart < harts; ++hart) {
    for (int port = 0; port < 2; ++port) {
      for (int page = 0; page < 2; ++page) {
        env.core(hart, port).push(request(pages[page], port));
        counts.add(hart);
      }
    }
  }
  world.drain();
  counts.check("reports with a full log");

  // Every report met a full log, and each one is counted as lost
  const uint32_t lost = uint32_t(4 * harts);
  const uint32_t status = log_status(world);
  if ((status & 0x1F) != uint32_t(kLogDepth) || (status >> 8 & 0xFF) != lost) {
    env.fail(format("ERR_STATUS 0x%08x after %u reports met a full log, expected %d entries and %u lost", status, lost,
                    kLogDepth, lost));
  }
}
