// Defect maps and erasure lists
#include "defect_map.h"

#include <cmath>
#include <stdexcept>

namespace lk {

namespace {

constexpr int kStoredBits = 288;
constexpr int kRecordPositions = 4;
constexpr int kMaxCount = 7;

// Draw with splitmix64, so that a seed gives the same map with every standard library
struct Random {
  uint64_t state;

  uint64_t next() {
    uint64_t z = (state += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }

  // Uniform in (0, 1]
  double unit() { return double((next() >> 11) + 1) * 0x1.0p-53; }
};

}  // namespace

DefectMap draw_defects(uint64_t seed, double ber, uint32_t words, double weak_fraction) {
  if (!(ber >= 0.0 && ber <= 1.0)) throw std::invalid_argument("draw_defects: ber outside 0 to 1");
  DefectMap map;
  if (ber == 0.0) return map;

  Random random{seed};
  const uint64_t positions = uint64_t(words) * kStoredBits;
  const double log_miss = std::log1p(-ber);

  // Skip to the next failing position with a geometric gap
  uint64_t position = 0;
  for (;;) {
    if (ber < 1.0) {
      const double gap = std::floor(std::log(random.unit()) / log_miss);
      if (gap >= double(positions - position)) break;
      position += uint64_t(gap);
    }
    if (position >= positions) break;

    DefectMap::Cell cell;
    cell.word = uint32_t(position / kStoredBits);
    cell.pos = uint16_t(position % kStoredBits);
    cell.stuck_value = random.next() & 1;
    cell.weak = random.unit() <= weak_fraction;
    map.cells.push_back(cell);
    position++;
  }
  return map;
}

std::vector<ErasureRecord> erasure_list(const DefectMap& map, uint32_t max_records, bool& overflowed) {
  std::vector<ErasureRecord> list;
  overflowed = false;
  size_t k = 0;
  while (k < map.cells.size()) {
    // Gather the cells of one word
    const uint32_t word = map.cells[k].word;
    ErasureRecord rec{word, 0, {0, 0, 0, 0}};
    for (; k < map.cells.size() && map.cells[k].word == word; k++) {
      if (rec.count < kRecordPositions) rec.pos[rec.count] = map.cells[k].pos;
      if (rec.count < kMaxCount) rec.count++;
    }

    if (list.size() == max_records) {
      overflowed = true;
      break;
    }
    list.push_back(rec);
  }
  return list;
}

}  // namespace lk
