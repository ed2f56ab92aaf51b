// =============================================================================
// tb_access.cpp : internal signals through the simulator's VPI
// =============================================================================

#include "tb_access.h"

#include <cstdio>
#include <cstdlib>
#include <map>

#include "tb_bits.h"
#include "tb_env.h"
#include "verilated_vpi.h"

namespace tb {

// =============================================================================
// Signal
// =============================================================================

Signal::Signal(const std::string& path, bool required) : path_(path) {
  // The scope name of the model comes first; both spellings are tried
  for (const char* root : {"top.pt_top.", "TOP.pt_top.", "pt_top."}) {
    std::string full = root + path;
    vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(full.c_str()), nullptr);
    if (handle) {
      handle_ = handle;
      width_ = vpi_get(vpiSize, handle);
      return;
    }
  }
  if (required) throw TestFailure(format("internal signal %s not found (not listed in tb_access.vlt?)", path.c_str()));
}

std::vector<uint32_t> Signal::read() const {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(static_cast<vpiHandle>(handle_), &value);
  std::vector<uint32_t> words((width_ + 31) / 32);
  for (size_t i = 0; i < words.size(); ++i) words[i] = value.value.vector[i].aval;
  if (width_ % 32) words.back() &= static_cast<uint32_t>(mask_of(width_ % 32));
  return words;
}

void Signal::write(const std::vector<uint32_t>& words) const {
  std::vector<s_vpi_vecval> vector((width_ + 31) / 32);
  for (size_t i = 0; i < vector.size(); ++i) {
    vector[i].aval = i < words.size() ? words[i] : 0;
    vector[i].bval = 0;
  }
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vector.data();
  vpi_put_value(static_cast<vpiHandle>(handle_), &value, nullptr, vpiNoDelay);
}

uint64_t Signal::field(int lsb, int width) const { return words_field(read(), lsb, width); }

void Signal::set_field(int lsb, int width, uint64_t value) const {
  std::vector<uint32_t> words = read();
  set_words_field(words, lsb, width, value);
  write(words);
}

uint64_t words_field(const std::vector<uint32_t>& words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int index = lsb + bit;
    if (index / 32 < int(words.size()) && (words[index / 32] >> (index % 32) & 1)) value |= uint64_t{1} << bit;
  }
  return value;
}

void set_words_field(std::vector<uint32_t>& words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int index = lsb + bit;
    if (index / 32 >= int(words.size())) break;
    const uint32_t mask = uint32_t{1} << (index % 32);
    words[index / 32] = (value >> bit & 1) ? (words[index / 32] | mask) : (words[index / 32] & ~mask);
  }
}

// =============================================================================
// Layouts and paths
// =============================================================================

EntryLayout::EntryLayout(model::Build build) {
  const bool hyp = build == model::Build::Hyp;
  ghash_width = hyp ? 4 : 1;
  vmid_width = hyp ? 14 : 1;
  vpn_width = hyp ? 47 : 45;
}

std::string l1_path(int hart, int port, const std::string& name) {
  return format("g_hart[%d].%s.u_array.%s", hart, port == kItlb ? "u_itlb" : "u_dtlb", name.c_str());
}

std::string l2_way_path(int hart, bool superpage, int way, int set) {
  return format("g_hart[%d].u_l2tlb.u_array.%s[%d].u_ram.storage_q[%d]", hart,
                superpage ? "g_sp_ram" : "g_small_ram", way, set);
}

// =============================================================================
// Cover points
// =============================================================================

namespace {

struct PlanPoints {
  std::map<std::string, uint64_t> counts;
  std::string stem;

  ~PlanPoints() {
    const char* folder = std::getenv("PT_COVERAGE_DIR");
    if (!folder || stem.empty()) return;
    const std::string path = std::string(folder) + "/" + stem + ".points";
    FILE* file = std::fopen(path.c_str(), "w");
    if (!file) return;
    for (const auto& [name, count] : counts) std::fprintf(file, "%s %llu\n", name.c_str(), (unsigned long long)count);
    std::fclose(file);
  }
};

PlanPoints& plan_points() {
  static PlanPoints points;
  return points;
}

}  // namespace

void cover(const std::string& name) { ++plan_points().counts[name]; }

void cover_run(const std::string& stem) { plan_points().stem = stem; }

}  // namespace tb
