// =============================================================================
// tb_axi.cpp : AXI5 subordinate over the sparse memory
// =============================================================================

#include "tb_axi.h"

#include <algorithm>

#include "tb_bits.h"

namespace tb {

namespace {

constexpr int kBurstIncr = 1;
constexpr int kBurstWrap = 2;
constexpr int kWalkerIds = 8;
constexpr int kSdWriteId = 8;

uint64_t load_le(const std::vector<uint8_t>& bytes, size_t offset) {
  uint64_t value = 0;
  for (int i = 7; i >= 0; --i) value = (value << 8) | bytes[offset + i];
  return value;
}

}  // namespace

// =============================================================================
// Address decode
// =============================================================================

int AxiSub::latency_for(uint64_t addr) {
  for (const SlowRange& range : slow) {
    if (addr >= range.lo && addr < range.hi) return range.latency;
  }
  return static_cast<int>(env_.random(cfg.latency_min, cfg.latency_max));
}

int AxiSub::error_for(uint64_t addr, size_t count, bool write) const {
  if (!memory->is_error(addr, count, write)) return kRespOkay;
  for (const DecodeErrorRange& range : decode_errors) {
    if (addr >= range.lo && addr < range.hi) return kRespDecerr;
  }
  return kRespSlverr;
}

void AxiSub::flush() {
  reads_.clear();
  writes_.clear();
  wbeats_.clear();
  wlast_.clear();
  bresps_.clear();
  r_valid_ = false;
  b_valid_ = false;
  r_index_ = -1;
  b_index_ = -1;
  ar_held_ = Held();
  aw_held_ = Held();
  open_bursts_ = 0;
}

// =============================================================================
// Sample: handshakes seen at this clock edge
// =============================================================================

void AxiSub::sample() {
  Vpt_top& dut = env_.dut();
  const uint64_t now = env_.cycle();

  // Checked from the first clock edge on, as for the translation ports
  if (env_.in_reset()) {
    if (env_.cycle() > 0 && (dut.axi_arvalid_o || dut.axi_awvalid_o || dut.axi_wvalid_o)) {
      env_.fail_later(format("AXI valid raised while the block is in reset (ar %d aw %d w %d)", dut.axi_arvalid_o,
                       dut.axi_awvalid_o, dut.axi_wvalid_o));
    }
    ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
    return;
  }

  check_stable();

  ar_fire_ = dut.axi_arvalid_o && ar_ready_;
  aw_fire_ = dut.axi_awvalid_o && aw_ready_;
  w_fire_  = dut.axi_wvalid_o && w_ready_;
  r_fire_  = r_valid_ && dut.axi_rready_o;
  b_fire_  = b_valid_ && dut.axi_bready_o;

  // Read address
  if (ar_fire_) {
    Read read;
    read.id = dut.axi_arid_o;
    read.addr = dut.axi_araddr_o;
    read.beats = dut.axi_arlen_o + 1;
    read.size = 1 << dut.axi_arsize_o;
    read.ar_cycle = now;
    read.seq = seq_++;
    read.resp = error_for(read.addr, size_t(dut.axi_arlen_o + 1) << dut.axi_arsize_o, false);
    if (dut.axi_arburst_o != kBurstIncr) env_.fail(format("AR burst type %d is not INCR", dut.axi_arburst_o));
    if (dut.axi_arlock_o) env_.fail("AR lock set");
    if (dut.axi_arprot_o != 1) env_.fail(format("AR prot %d, expected 1", dut.axi_arprot_o));
    if (read.id < kWalkerIds) {
      if (dut.axi_arsize_o != 3 || dut.axi_arlen_o != 0 || (read.addr & 7) != 0) {
        env_.fail(format("PTE read id %d addr 0x%llx size %d len %d malformed", read.id,
                         (unsigned long long)read.addr, dut.axi_arsize_o, dut.axi_arlen_o));
      }
      if (dut.axi_arcache_o != 0xF || dut.axi_arqos_o != 0) env_.fail("PTE read cache or QoS field wrong");
      for (const Read& other : reads_) {
        if (other.id == read.id) env_.fail(format("two reads outstanding on walk slot %d", read.id));
      }
    } else if (read.id <= 9) {
      if (dut.axi_arsize_o != 4 || dut.axi_arlen_o > 7 || (read.addr & 0xFF) != 0) {
        env_.fail(format("payload read id %d addr 0x%llx size %d len %d malformed", read.id,
                         (unsigned long long)read.addr, dut.axi_arsize_o, dut.axi_arlen_o));
      }
      if (dut.axi_arcache_o != 0xF || dut.axi_arqos_o != 15) env_.fail("payload read cache or QoS field wrong");
    } else {
      env_.fail(format("read on unexpected id %d", read.id));
    }
    read.due = now + latency_for(read.addr);
    if (capture_at_issue && read.resp == kRespOkay) {
      for (int beat = 0; beat < read.beats; ++beat) {
        const uint64_t beat_addr = (read.addr & ~uint64_t(read.size - 1)) + uint64_t(beat) * read.size;
        const uint64_t block = beat_addr & ~uint64_t(15);
        read.captured.push_back(memory->read64(block));
        read.captured.push_back(memory->read64(block + 8));
      }
    }
    reads_.push_back(read);
    ++reads_total;
    int walker = 0;
    for (const Read& other : reads_) walker += other.id < kWalkerIds;
    max_walker_reads = std::max(max_walker_reads, walker);
    max_reads_outstanding = std::max(max_reads_outstanding, static_cast<int>(reads_.size()));
    if (reads_.size() > 10) env_.fail("more than 10 reads outstanding");
    ReadEvent event{read.id, read.addr, read.beats, now, 0, read.resp};
    if (env_.options.verbose) {
      env_.note(format("AR id %d addr 0x%llx beats %d", read.id, (unsigned long long)read.addr, read.beats));
    }
    if (on_read_issue) on_read_issue(event);
  }

  // Write address
  if (aw_fire_) {
    Write write;
    write.id = dut.axi_awid_o;
    write.addr = dut.axi_awaddr_o;
    write.beats = dut.axi_awlen_o + 1;
    write.size = 1 << dut.axi_awsize_o;
    write.atop = dut.axi_awatop_o;
    write.aw_cycle = now;
    const int burst = write.atop != 0 && (write.addr & 8) ? kBurstWrap : kBurstIncr;
    if (dut.axi_awburst_o != burst) env_.fail(format("AW burst type %d, expected %d", dut.axi_awburst_o, burst));
    if (dut.axi_awlock_o) env_.fail("AW lock set");
    if (dut.axi_awprot_o != 1) env_.fail(format("AW prot %d, expected 1", dut.axi_awprot_o));
    if (write.atop != 0) {
      if (write.atop != kAtomicCompare) env_.fail(format("AWATOP 0x%x is not AtomicCompare", write.atop));
      if (write.id >= kWalkerIds) env_.fail(format("atomic on id %d", write.id));
      if (dut.axi_awsize_o != 4 || dut.axi_awlen_o != 0 || (write.addr & 7) != 0) {
        env_.fail(format("AtomicCompare addr 0x%llx size %d len %d malformed", (unsigned long long)write.addr,
                         dut.axi_awsize_o, dut.axi_awlen_o));
      }
      for (const Read& other : reads_) {
        if (other.id == write.id) env_.fail(format("atomic and read outstanding on walk slot %d", write.id));
      }
      if (dut.axi_awcache_o != 0xF || dut.axi_awqos_o != 0) env_.fail("AtomicCompare cache or QoS field wrong");
    } else {
      if (write.id != kSdWriteId) env_.fail(format("write on id %d", write.id));
      if (dut.axi_awsize_o != 4 || (write.addr & 0xF) != 0) env_.fail("shootdown write size or alignment wrong");
      if (dut.axi_awcache_o != 0x3 || dut.axi_awqos_o != 15) env_.fail("shootdown write cache or QoS field wrong");
    }
    if (env_.options.verbose) {
      env_.note(format("AW id %d addr 0x%llx beats %d atop 0x%x", write.id, (unsigned long long)write.addr,
                       write.beats, write.atop));
    }
    writes_.push_back(write);
    int pending = 0;
    for (const Write& other : writes_) pending += other.id == kSdWriteId;
    for (const Bresp& other : bresps_) pending += other.id == kSdWriteId;
    max_sd_writes = std::max(max_sd_writes, pending);
    if (pending > 4) env_.fail("more than 4 shootdown writes outstanding");
  }

  // Write data
  if (w_fire_) {
    std::vector<uint8_t> data(16), strobe(16);
    for (int i = 0; i < 16; ++i) {
      data[i] = static_cast<uint8_t>(get_bits(dut.axi_wdata_o, 8 * i, 8));
      strobe[i] = static_cast<uint8_t>((dut.axi_wstrb_o >> i) & 1);
    }
    wbeats_.emplace_back(data, strobe);
    wlast_.push_back(dut.axi_wlast_o);
  }

  // Read data
  if (r_fire_) {
    Read& read = reads_[r_index_];
    if (env_.options.verbose) {
      env_.note(format("R id %d beat %d resp %d data 0x%016llx_%016llx", read.id, read.sent, read.resp,
                       (unsigned long long)get_bits(dut.axi_rdata_i, 64, 64),
                       (unsigned long long)get_bits(dut.axi_rdata_i, 0, 64)));
    }
    ++read.sent;
    if (read.sent == read.beats) {
      ReadEvent event{read.id, read.addr, read.beats, read.ar_cycle, now, read.resp};
      if (!read.atomic) {
        if (on_read_done) on_read_done(event);
      }
      reads_.erase(reads_.begin() + r_index_);
    }
    r_valid_ = false;
    r_index_ = -1;
  }

  // Write response
  if (b_fire_) {
    if (on_bresp) on_bresp(bresps_[b_index_].id, bresps_[b_index_].resp, now);
    bresps_.erase(bresps_.begin() + b_index_);
    b_valid_ = false;
    b_index_ = -1;
  }

  // Match write data to addresses, in order
  while (!writes_.empty() && !wbeats_.empty()) {
    Write& write = writes_.front();
    const bool last = wlast_.front();
    write.data.insert(write.data.end(), wbeats_.front().first.begin(), wbeats_.front().first.end());
    write.strobe.insert(write.strobe.end(), wbeats_.front().second.begin(), wbeats_.front().second.end());
    wbeats_.pop_front();
    wlast_.erase(wlast_.begin());
    ++write.got;
    if (last != (write.got == write.beats)) {
      env_.fail(format("WLAST wrong on beat %d of %d for write to 0x%llx", write.got, write.beats,
                       (unsigned long long)write.addr));
    }
    if (write.got == write.beats) {
      Write done = write;
      writes_.pop_front();
      finish_write(done);
    }
  }
}

// Manager rule: a valid stays up, with its payload, until ready
void AxiSub::check_stable() {
  Vpt_top& dut = env_.dut();
  if (ar_held_.valid) {
    if (!dut.axi_arvalid_o || dut.axi_araddr_o != ar_held_.addr || dut.axi_arid_o != ar_held_.id ||
        dut.axi_arlen_o != ar_held_.len) {
      env_.fail("ARVALID or AR payload changed before ARREADY");
    }
  }
  if (aw_held_.valid) {
    if (!dut.axi_awvalid_o || dut.axi_awaddr_o != aw_held_.addr || dut.axi_awid_o != aw_held_.id ||
        dut.axi_awlen_o != aw_held_.len) {
      env_.fail("AWVALID or AW payload changed before AWREADY");
    }
  }
  ar_held_.valid = dut.axi_arvalid_o && !ar_ready_;
  ar_held_.addr = dut.axi_araddr_o;
  ar_held_.id = dut.axi_arid_o;
  ar_held_.len = dut.axi_arlen_o;
  aw_held_.valid = dut.axi_awvalid_o && !aw_ready_;
  aw_held_.addr = dut.axi_awaddr_o;
  aw_held_.id = dut.axi_awid_o;
  aw_held_.len = dut.axi_awlen_o;
}

// =============================================================================
// Write completion
// =============================================================================

void AxiSub::finish_write(Write& write) {
  const uint64_t now = env_.cycle();

  // AtomicCompare: executes when its read data is sent
  if (write.atop == kAtomicCompare) {
    Read read;
    read.id = write.id;
    read.addr = write.addr;
    read.beats = 1;
    read.size = 8;
    read.atomic = true;
    read.ar_cycle = write.aw_cycle;
    read.seq = seq_++;
    read.resp = error_for(write.addr, 8, true);
    read.due = now + latency_for(write.addr);
    const size_t lane = (write.addr >> 3) & 1;
    for (int i = 0; i < 16; ++i) {
      if (!write.strobe[i]) env_.fail("AtomicCompare WSTRB does not cover 16 bytes");
    }
    read.compare = load_le(write.data, lane * 8);
    read.swap = load_le(write.data, (1 - lane) * 8);
    reads_.push_back(read);
    ++atomics_total;
    return;
  }

  WriteEvent event;
  event.id = write.id;
  event.addr = write.addr;
  event.beats = write.beats;
  event.aw_cycle = write.aw_cycle;
  event.last_beat_cycle = now;
  event.apply_cycle = now;
  event.data = write.data;
  event.strobe = write.strobe;
  event.resp = error_for(write.addr & ~uint64_t(write.size - 1), size_t(write.beats) * write.size, true);
  for (int beat = 0; beat < write.beats; ++beat) {
    const uint64_t beat_addr = (write.addr & ~uint64_t(write.size - 1)) + uint64_t(beat) * write.size;
    const uint64_t block = beat_addr & ~uint64_t(15);
    for (int half = 0; half < 2; ++half) {
      uint64_t word = memory->read64(block + 8 * half);
      bool touched = false;
      for (int i = 0; i < 8; ++i) {
        const size_t index = beat * 16 + half * 8 + i;
        if (!write.strobe[index]) continue;
        word &= ~(uint64_t(0xFF) << (8 * i));
        word |= uint64_t(write.data[index]) << (8 * i);
        touched = true;
      }
      if (touched && event.resp == kRespOkay) memory->write64(block + 8 * half, word);
    }
  }
  const int b_delay = cfg.b_latency >= 0 ? cfg.b_latency : latency_for(write.addr);
  Bresp bresp{write.id, event.resp, now + b_delay, seq_++};
  bresps_.push_back(bresp);
  if (on_write) on_write(event);
}

// =============================================================================
// Drive: outputs for the next cycle
// =============================================================================

void AxiSub::drive() {
  Vpt_top& dut = env_.dut();
  const uint64_t now = env_.cycle();

  if (env_.in_reset()) {
    flush();
    dut.axi_arready_i = dut.axi_awready_i = dut.axi_wready_i = 0;
    dut.axi_rvalid_i = dut.axi_bvalid_i = 0;
    ar_ready_ = aw_ready_ = w_ready_ = false;
    return;
  }

  ar_ready_ = env_.chance(cfg.ar_ready);
  aw_ready_ = env_.chance(cfg.aw_ready);
  w_ready_ = env_.chance(cfg.w_ready);

  // Read data: hold a presented beat, else pick one that is due
  if (!r_valid_ && !env_.chance(cfg.r_gap)) {
    int pick = -1;
    if (!cfg.interleave) {
      for (size_t i = 0; i < reads_.size(); ++i) {
        if (reads_[i].sent > 0) pick = static_cast<int>(i);
      }
    }
    if (pick < 0) {
      std::vector<int> eligible;
      for (size_t i = 0; i < reads_.size(); ++i) {
        const Read& read = reads_[i];
        if (read.due > now) continue;
        bool oldest = true;
        for (const Read& other : reads_) {
          if (other.id == read.id && other.seq < read.seq) oldest = false;
        }
        if (oldest) eligible.push_back(static_cast<int>(i));
      }
      if (!eligible.empty()) pick = eligible[env_.random(0, eligible.size() - 1)];
    }
    if (pick >= 0) {
      Read& read = reads_[pick];
      r_valid_ = true;
      r_index_ = pick;
      const uint64_t beat_addr = (read.addr & ~uint64_t(read.size - 1)) + uint64_t(read.sent) * read.size;
      const uint64_t block = beat_addr & ~uint64_t(15);
      uint64_t low = 0, high = 0;
      if (read.atomic) {
        complete_atomic(read);
        const uint64_t value = read.atomic_old;
        if (read.addr & 8) high = value; else low = value;
      } else if (!read.captured.empty()) {
        low = read.captured[2 * read.sent];
        high = read.captured[2 * read.sent + 1];
      } else if (read.resp == kRespOkay) {
        low = memory->read64(block);
        high = memory->read64(block + 8);
      }
      set_bits(dut.axi_rdata_i, 0, 64, low);
      set_bits(dut.axi_rdata_i, 64, 64, high);
      dut.axi_rid_i = read.id;
      dut.axi_rresp_i = read.resp;
      dut.axi_rlast_i = read.sent + 1 == read.beats;
    }
  }
  dut.axi_rvalid_i = r_valid_;

  // Write response, in order per ID
  if (!b_valid_ && !env_.chance(cfg.b_gap)) {
    std::vector<int> eligible;
    for (size_t i = 0; i < bresps_.size(); ++i) {
      if (bresps_[i].due > now) continue;
      bool oldest = true;
      for (const Bresp& other : bresps_) {
        if (other.id == bresps_[i].id && other.seq < bresps_[i].seq) oldest = false;
      }
      if (oldest) eligible.push_back(static_cast<int>(i));
    }
    if (!eligible.empty()) {
      b_index_ = eligible[env_.random(0, eligible.size() - 1)];
      b_valid_ = true;
      dut.axi_bid_i = bresps_[b_index_].id;
      dut.axi_bresp_i = bresps_[b_index_].resp;
    }
  }
  dut.axi_bvalid_i = b_valid_;

  dut.axi_arready_i = ar_ready_;
  dut.axi_awready_i = aw_ready_;
  dut.axi_wready_i = w_ready_;
}

// The compare and swap happen atomically when the read data leaves
void AxiSub::complete_atomic(Read& read) {
  const uint64_t now = env_.cycle();
  if (read.resp == kRespOkay) {
    read.atomic_old = memory->read64(read.addr);
    if (read.atomic_old == read.compare) {
      memory->write64(read.addr, read.swap);
    } else {
      ++atomics_failed;
    }
  }
  WriteEvent event;
  event.id = read.id;
  event.addr = read.addr;
  event.beats = 1;
  event.atop = kAtomicCompare;
  event.aw_cycle = read.ar_cycle;
  event.apply_cycle = now;
  event.resp = read.resp;
  for (int i = 0; i < 8; ++i) {
    event.data.push_back(static_cast<uint8_t>(read.compare >> (8 * i)));
  }
  for (int i = 0; i < 8; ++i) {
    event.data.push_back(static_cast<uint8_t>(read.swap >> (8 * i)));
  }
  Bresp bresp{read.id, read.resp, now, seq_++};
  bresps_.push_back(bresp);
  if (on_write) on_write(event);
}

}  // namespace tb
