// Defect maps and erasure lists
#pragma once

#include <cstdint>
#include <vector>

#include "ols_select.h"

namespace lk {

// Stuck and weak cells of one region
struct DefectMap {
  struct Cell {
    uint32_t word;
    uint16_t pos;
    bool stuck_value;
    bool weak;
  };
  std::vector<Cell> cells;  // sorted by word, then pos
};

constexpr uint32_t kRegionWords = 32768;  // 1 MiB of 256-bit words
constexpr uint32_t kDefaultListRecords = 256;

// Every stored position (288 per word) of every word fails independently with probability ber. A failing
// cell is weak with probability weak_fraction and stuck otherwise.
DefectMap draw_defects(uint64_t seed, double ber, uint32_t words, double weak_fraction);

// The erasure list that a complete march of the region would find, in word order, capped at max_records.
// The march finds weak cells as well as stuck ones. overflowed is set when more words fail than fit.
std::vector<ErasureRecord> erasure_list(const DefectMap& map, uint32_t max_records, bool& overflowed);

}  // namespace lk
