// System address map model
#pragma once

#include <cstdint>

namespace tb {

struct MapCfg {
  int granule = 0;
  bool column_low = true;
  bool xor_en = false;
  int carve_k = 0;
};

struct DramAddr {
  int pc = 0;
  int bank = 0;
  int row = 0;
  int col = 0;

  int group() const { return bank >> 2; }
  int sid() const { return bank >> 4; }
  int region() const { return row >> 4; }
  // Key of one column inside its PC
  uint32_t key() const { return (uint32_t(bank) << 18) | (uint32_t(row) << 4) | uint32_t(col); }
  static DramAddr from_key(int pc, uint32_t key) {
    DramAddr a;
    a.pc = pc;
    a.bank = (key >> 18) & 63;
    a.row = (key >> 4) & 0x3fff;
    a.col = key & 15;
    return a;
  }
};

class AddrMap {
 public:
  static constexpr int kLineBits = 24;
  static constexpr int kRegions = 1024;

  AddrMap(int num_pcs, const MapCfg& cfg) : num_pcs_(num_pcs), cfg_(cfg) {
    pc_bits_ = 0;
    while ((1 << pc_bits_) < num_pcs) pc_bits_++;
  }

  const MapCfg& cfg() const { return cfg_; }
  void set_cfg(const MapCfg& cfg) { cfg_ = cfg; }
  int num_pcs() const { return num_pcs_; }

  // Decode one byte address; false when the address is a DECERR
  bool decode(uint64_t addr, DramAddr& out) const {
    const uint64_t line = addr >> 6;
    const int g = cfg_.granule;
    const uint64_t low_mask = (uint64_t{1} << g) - 1;
    const int pc_raw = int((line >> g) & uint64_t(num_pcs_ - 1));
    const uint64_t local = (line & low_mask) | ((line >> (g + pc_bits_)) << g);
    const bool upper = (local >> kLineBits) != 0;
    const uint32_t l = uint32_t(local & ((1u << kLineBits) - 1));

    int group, col;
    if (cfg_.column_low) {
      col = l & 15;
      group = (l >> 4) & 15;
    } else {
      group = l & 15;
      col = (l >> 4) & 15;
    }
    int ba = (l >> 8) & 3;
    const int row = int(l >> 10);
    int pc = pc_raw;
    if (cfg_.xor_en) {
      group ^= row & 15;
      ba ^= (row >> 4) & 3;
      pc ^= (row >> 6) & 7 & (num_pcs_ - 1);
    }
    out.pc = pc;
    out.bank = group * 4 + ba;
    out.row = row;
    out.col = col;
    return !upper && out.region() < kRegions - cfg_.carve_k;
  }

  bool inside(uint64_t addr) const {
    DramAddr unused;
    return decode(addr, unused);
  }

  // Byte address of the first byte of a column's line
  uint64_t encode(const DramAddr& a) const {
    int group = a.group();
    int ba = a.bank & 3;
    int pc_raw = a.pc;
    if (cfg_.xor_en) {
      group ^= a.row & 15;
      ba ^= (a.row >> 4) & 3;
      pc_raw ^= (a.row >> 6) & 7 & (num_pcs_ - 1);
    }
    const uint32_t low8 = cfg_.column_low ? uint32_t(group << 4 | a.col) : uint32_t(a.col << 4 | group);
    const uint64_t l = (uint64_t(a.row) << 10) | (uint64_t(ba) << 8) | low8;
    const int g = cfg_.granule;
    const uint64_t low_mask = (uint64_t{1} << g) - 1;
    const uint64_t line = (l & low_mask) | (uint64_t(pc_raw) << g) | ((l >> g) << (g + pc_bits_));
    return line << 6;
  }

  // Bytes of the AXI address space, carve-out excluded
  uint64_t capacity() const { return uint64_t(num_pcs_) * uint64_t(kRegions - cfg_.carve_k) << 20; }
  // Bytes spanned by the used address bits
  uint64_t span() const { return uint64_t{1} << (6 + kLineBits + pc_bits_); }

 private:
  int num_pcs_;
  int pc_bits_;
  MapCfg cfg_;
};

}  // namespace tb
