// =============================================================================
// tb_access.h : internal signals through the simulator's VPI
// =============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "pt_model.h"

namespace tb {

// =============================================================================
// One internal signal of pt_top
// =============================================================================

class Signal {
 public:
  Signal() = default;

  // Path below pt_top, such as "g_hart[0].u_itlb.u_array.valid_q". A required
  // signal fails the test when its name does not resolve.
  explicit Signal(const std::string& path, bool required = true);

  bool found() const { return handle_ != nullptr; }
  const std::string& path() const { return path_; }
  int width() const { return width_; }

  std::vector<uint32_t> read() const;
  void write(const std::vector<uint32_t>& words) const;

  uint64_t field(int lsb, int width) const;
  void set_field(int lsb, int width, uint64_t value) const;
  bool bit(int index) const { return field(index, 1) != 0; }
  void flip(int index) const { set_field(index, 1, !bit(index)); }

 private:
  void* handle_ = nullptr;
  int width_ = 0;
  std::string path_;
};

uint64_t words_field(const std::vector<uint32_t>& words, int lsb, int width);
void set_words_field(std::vector<uint32_t>& words, int lsb, int width, uint64_t value);

// =============================================================================
// TLB entry layouts
// =============================================================================

// Field positions of pt_tlb_entry_t (L1) and of the L2 RAM word in a build
struct EntryLayout {
  int ghash_width = 4;
  int vmid_width = 14;
  int vpn_width = 47;

  explicit EntryLayout(model::Build build);

  // L1 entry, from its least significant bit
  int l1_ppn() const { return ghash_width + 11; }
  int l1_size() const { return l1_ppn() + 44 + 3 + vmid_width + 16; }
  int l1_vpn() const { return l1_size() + 3; }
  int l1_width() const { return l1_vpn() + vpn_width; }

  // L2 RAM word: parity in bits 1:0 (bit 0 over the tag half), then gperm,
  // perm, PPN, vs_bare, VMID, ASID and tag. Valid, V, G, frag, gbig and
  // ghash are flops beside the RAM, which the parity covers too.
  int l2_ppn() const { return 2 + 4 + 5; }
  int l2_vs_bare() const { return l2_ppn() + 44; }
  int l2_vmid() const { return l2_vs_bare() + 1; }
  int l2_asid() const { return l2_vmid() + vmid_width; }
  int l2_tag() const { return l2_asid() + 16; }
  int l2_tag_width() const { return vpn_width - 8; }
  int l2_width() const { return l2_tag() + l2_tag_width(); }
};

// =============================================================================
// Array views of one hart
// =============================================================================

std::string l1_path(int hart, int port, const std::string& name);
std::string l2_way_path(int hart, bool superpage, int way, int set);

// =============================================================================
// Cover points of the test plan
// =============================================================================

// Counts a hit of a named point. When PT_COVERAGE_DIR is set, the counts of the
// run are written there as STEM.points at exit, one "name count" a line.
void cover(const std::string& name);
void cover_run(const std::string& stem);

}  // namespace tb
