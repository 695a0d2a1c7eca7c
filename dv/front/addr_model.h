// Address map model, written from the specification
#pragma once

#include <cstdint>

struct Cfg {
  unsigned granule = 0;
  bool column_low = false;
  bool xor_en = false;
  unsigned carve_k = 0;
};

struct Mapped {
  unsigned pc = 0;
  unsigned row = 0;
  unsigned group = 0;
  unsigned bank = 0;
  unsigned col = 0;
  unsigned region = 0;
  bool decerr = false;
  bool operator==(const Mapped& o) const {
    return pc == o.pc && row == o.row && group == o.group && bank == o.bank && col == o.col &&
           region == o.region && decerr == o.decerr;
  }
  // pc_addr_t packing: row, sid, bg, ba, col from the top
  uint32_t packed() const { return (row << 10) | (group << 6) | (bank << 4) | col; }
};

constexpr unsigned kLineBits = 27;

// map_cfg_t packing: carve_k [10:0], xor_en [11], order [12], granule [15:13]
inline uint32_t cfg_word(const Cfg& cfg) {
  return (cfg.carve_k & 0x7ff) | (uint32_t(cfg.xor_en) << 11) | (uint32_t(cfg.column_low) << 12) |
         (cfg.granule << 13);
}

inline Mapped model(uint64_t addr, unsigned pc_bits, const Cfg& cfg) {
  uint64_t line = (addr >> 6) & ((uint64_t(1) << kLineBits) - 1);
  uint64_t pc_mask = (uint64_t(1) << pc_bits) - 1;
  uint64_t low = line & ((uint64_t(1) << cfg.granule) - 1);
  uint64_t high = line >> (cfg.granule + pc_bits);
  uint64_t local = (low | (high << cfg.granule)) & 0xffffff;
  Mapped m;
  m.pc = unsigned((line >> cfg.granule) & pc_mask);
  if (cfg.column_low) {
    m.col = unsigned(local & 15);
    m.group = unsigned((local >> 4) & 15);
  } else {
    m.group = unsigned(local & 15);
    m.col = unsigned((local >> 4) & 15);
  }
  m.bank = unsigned((local >> 8) & 3);
  m.row = unsigned(local >> 10);
  if (cfg.xor_en) {
    m.group ^= m.row & 15;
    m.bank ^= (m.row >> 4) & 3;
    m.pc ^= unsigned((m.row >> 6) & pc_mask);
  }
  m.region = m.row >> 4;
  bool upper = (line >> (24 + pc_bits)) != 0;
  m.decerr = upper || int(m.region) >= 1024 - int(cfg.carve_k);
  return m;
}

// Line address from a PC address, undoing the map
inline uint64_t inverse(const Mapped& m, unsigned pc_bits, const Cfg& cfg) {
  unsigned group = m.group;
  unsigned bank = m.bank;
  unsigned pc = m.pc;
  uint64_t pc_mask = (uint64_t(1) << pc_bits) - 1;
  if (cfg.xor_en) {
    group ^= m.row & 15;
    bank ^= (m.row >> 4) & 3;
    pc ^= unsigned((m.row >> 6) & pc_mask);
  }
  uint64_t local = (uint64_t(m.row) << 10) | (uint64_t(bank) << 8);
  local |= cfg.column_low ? (uint64_t(group) << 4) | m.col : (uint64_t(m.col) << 4) | group;
  uint64_t low = local & ((uint64_t(1) << cfg.granule) - 1);
  uint64_t high = local >> cfg.granule;
  return low | (uint64_t(pc) << cfg.granule) | (high << (cfg.granule + pc_bits));
}

inline Mapped unpack(unsigned pc, uint32_t pc_addr) {
  Mapped m;
  m.pc = pc;
  m.col = pc_addr & 15;
  m.bank = (pc_addr >> 4) & 3;
  m.group = (pc_addr >> 6) & 15;
  m.row = pc_addr >> 10;
  m.region = m.row >> 4;
  return m;
}
