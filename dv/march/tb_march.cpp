// March engine testbench
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_march_top.h"
#include "defect_map.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace {

// Stop at the first failed test when LK_STOP_ON_FAIL=1, as mutant runs set it
bool stop_on_fail() {
  static const bool stop = [] {
    const char* value = std::getenv("LK_STOP_ON_FAIL");
    return value != nullptr && std::strcmp(value, "1") == 0;
  }();
  return stop;
}

void stop_here() {
  if (!stop_on_fail()) return;
  printf("march: stopped at the first failure\n");
  fflush(stdout);
  std::exit(1);
}

constexpr int kBlockColumns = 16;
constexpr int kRegionBlocks = 1024;
constexpr int kDataBits = 512;
constexpr int kWordSideband = 32;
constexpr int kFailDepth = 256;
constexpr int kRawRead = 9;
constexpr int kRawWrite = 10;
constexpr int kScrub = 5;
constexpr int kDefectSlot = 6;
constexpr int kScrubSlot = 7;
constexpr int kDefectBuf = 32 + kDefectSlot;
constexpr int kPcs = 2;

enum Op { W0 = 0, W1 = 1, R0 = 2, R1 = 3 };

struct Element {
  bool down;
  std::vector<Op> ops;
};

// A line as eight 64-bit data lanes and the 64-bit sideband
struct Line {
  uint64_t lane[9] = {};
  bool bit(int b) const { return (lane[b / 64] >> (b % 64)) & 1; }
  void set(int b, bool v) {
    if (v) lane[b / 64] |= uint64_t(1) << (b % 64);
    else lane[b / 64] &= ~(uint64_t(1) << (b % 64));
  }
};

// Stuck cells keep their value. A weak cell with value v cannot change from v to the other value, and it
// powers up holding the other value, so only a march that writes v and then the inverse finds it.
struct Cell {
  int bit;
  bool value;
  bool weak;
  bool state;
};

// A one-time wrong bit in the response of one read, which only the record can show
struct Flip {
  int element;  // -1 for the scan
  int op;
  uint32_t column;
  int bit;
};

struct Expected {
  int element;
  int op_index;
  Op op;
  uint32_t column;
};

struct Test {
  std::string name;
  uint32_t blocks = 16;
  std::vector<Element> elements;
  uint64_t background = 0;
  lk::DefectMap defects;
  std::vector<Flip> flips;
  int pc = 1;
  int region = 0x155;
  double ready = 1.0;
  int delay_min = 8;
  int delay_span = 0;
  double noise = 0.0;
  size_t hold = 0;  // responses wait until this many are due and then return back to back
  bool reorder = false;  // any due response may return first, except behind an older one to its line
  uint64_t seed = 1;
  bool report_rate = false;
};

int line_bit(uint16_t pos, uint32_t word) {
  const int w = word & 1;
  if (pos < 256) return 256 * w + pos;
  return kDataBits + kWordSideband * w + (pos - 256);
}

std::vector<Element> march_c_minus() {
  return {{false, {W0}},     {false, {R0, W1}}, {false, {R1, W0}},
          {true, {R0, W1}},  {true, {R1, W0}},  {false, {R0}}};
}

// Zero fill of one region and its slot
struct FillTest {
  std::string name;
  uint32_t pc = 0;
  uint32_t region = 0;
  uint32_t carve_k = 0;
  int slot_class = 0;
  uint32_t slot = 0;
  double ready = 1.0;
  uint64_t seed = 1;
  // Cycles before the invalidate is taken, and cycles that the PC then takes to drop the columns
  uint32_t inval_wait = 0;
  uint32_t inval_hold = 1;
};

class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->errorLimit(stop_on_fail() ? 1 : 1000000);
    context_->assertOn(false);
    top_.reset(new Vtb_march_top(context_.get(), "top"));
  }

  ~Bench() { top_->final(); }

  bool run(const Test& test);
  bool run_fill(const FillTest& test);

  int passed = 0;
  int failed = 0;

 private:
  void tick() {
    top_->clk_i = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
  }

  void reset() {
    top_->rst_ni = 0;
    context_->assertOn(true);
    top_->start_i = 0;
    top_->req_ready_i = 0;
    top_->rsp_valid_i = 0;
    top_->fill_start_i = 0;
    top_->fill_req_ready_i = 0;
    top_->fill_inval_ready_i = 0;
    top_->fill_inval_busy_i = 0;
    for (int i = 0; i < 4; i++) tick();
    top_->rst_ni = 1;
    tick();
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_march_top> top_;
};

// Every data line of the region, then every line of the rows of its slot. Slot s starts at carve-out
// row 16 (1024 - K) + 4 s, and a class-c slot covers 4, 8 or 16 rows of 1,024 lines each.
bool Bench::run_fill(const FillTest& test) {
  std::mt19937_64 rng(test.seed);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<std::string> errors;
  auto fail = [&](const std::string& text) {
    if (errors.size() < 8) errors.push_back(text);
  };
  const int assertions_before = context_->errorCount();
  reset();

  std::vector<uint32_t> want;
  for (uint32_t column = 0; column < 16384; column++) want.push_back((test.region << 14) | column);
  if (test.slot_class != 0) {
    const uint32_t first_row = 16 * (1024 - test.carve_k) + 4 * test.slot;
    const uint32_t rows = 4u << (test.slot_class - 1);
    for (uint32_t row = first_row; row < first_row + rows; row++) {
      for (uint32_t column = 0; column < 1024; column++) want.push_back((row << 10) | column);
    }
  }

  top_->pc_i = test.pc;
  top_->region_i = test.region;
  top_->carve_k_i = test.carve_k;
  top_->fill_class_i = test.slot_class;
  top_->fill_slot_i = test.slot;
  top_->fill_start_i = 1;
  tick();
  top_->fill_start_i = 0;

  // Take the slot's invalidate and the requests until the unit goes idle. No write may come before the
  // invalidate has been taken and its columns dropped.
  std::vector<uint32_t> got;
  uint64_t cycles = 0;
  const uint64_t limit = 8 * want.size() + 1000 + test.inval_wait + test.inval_hold;
  int invalidates = 0;
  uint32_t inval_waited = 0;
  uint32_t hold_left = 0;
  while ((top_->fill_busy_o || top_->fill_req_valid_o) && cycles < limit) {
    top_->fill_req_ready_i = unit(rng) < test.ready;
    top_->fill_inval_busy_i = hold_left > 0 || (top_->fill_inval_valid_o != 0);
    top_->fill_inval_ready_i = top_->fill_inval_valid_o && inval_waited >= test.inval_wait;
    top_->eval();
    if (top_->fill_inval_valid_o) {
      if (top_->fill_inval_pc_o != test.pc || top_->fill_inval_slot_o != test.slot ||
          top_->fill_inval_class_o != static_cast<uint32_t>(test.slot_class)) {
        fail("invalidate names PC " + std::to_string(top_->fill_inval_pc_o) + ", slot " +
             std::to_string(top_->fill_inval_slot_o) + ", class " + std::to_string(top_->fill_inval_class_o));
      }
      if (top_->fill_inval_ready_i) {
        invalidates++;
        hold_left = test.inval_hold;
        inval_waited = 0;
      } else {
        inval_waited++;
      }
    } else if (hold_left > 0) {
      hold_left--;
    }
    if (top_->fill_req_valid_o && (invalidates == 0) != (test.slot_class == 0)) {
      fail("write presented before the slot's invalidate was taken");
    }
    if (top_->fill_req_valid_o && (top_->fill_inval_valid_o || top_->fill_inval_busy_i)) {
      fail("write presented while the slot's invalidate waits");
    }
    if (top_->fill_req_valid_o && top_->fill_req_ready_i) {
      got.push_back(top_->fill_req_addr_o);
      if (top_->fill_req_kind_o != kRawWrite) fail("request kind " + std::to_string(top_->fill_req_kind_o));
      if (top_->fill_req_pc_o != test.pc) fail("request PC");
      if ((top_->fill_req_tag_o >> 3) != kDefectSlot) fail("tag slot");
      if (top_->fill_req_buf_idx_o != kDefectBuf) fail("buffer index");
      if (top_->fill_req_nonzero_o) fail("write data not zero");
    }
    tick();
    cycles++;
  }
  if (top_->fill_busy_o) fail("still busy after " + std::to_string(cycles) + " cycles");
  if (invalidates != (test.slot_class != 0 ? 1 : 0)) {
    fail(std::to_string(invalidates) + " invalidates for a class " + std::to_string(test.slot_class) + " slot");
  }

  // Each line exactly once, in the order above
  if (got != want) {
    std::vector<uint32_t> sorted_got = got;
    std::vector<uint32_t> sorted_want = want;
    std::sort(sorted_got.begin(), sorted_got.end());
    std::sort(sorted_want.begin(), sorted_want.end());
    fail(sorted_got == sorted_want ? "lines out of order" :
         "lines " + std::to_string(got.size()) + ", expected " + std::to_string(want.size()));
  }
  const uint64_t inval_cycles = test.slot_class != 0 ? test.inval_wait + test.inval_hold + 3 : 0;
  if (test.ready == 1.0 && cycles > want.size() + 2 + inval_cycles) {
    fail("took " + std::to_string(cycles) + " cycles for " + std::to_string(want.size()) + " lines");
  }
  if (context_->errorCount() != assertions_before) fail("assertion failed");

  const bool ok = errors.empty();
  printf("%s: %s (%zu lines in %llu cycles)\n", ok ? "PASS" : "FAIL", test.name.c_str(), want.size(),
         (unsigned long long)cycles);
  for (const std::string& e : errors) printf("  %s\n", e.c_str());
  fflush(stdout);
  (ok ? passed : failed)++;
  if (!ok) stop_here();
  return ok;
}

// The march order: blocks in the element's direction, each operation over the block's columns in
// the same direction, then the next operation
std::vector<Expected> march_sequence(const Test& test) {
  std::vector<Element> elements = test.elements;
  elements.push_back({false, {W0, R0, W1, R1}});
  std::vector<Expected> sequence;
  for (size_t e = 0; e < elements.size(); e++) {
    const Element& element = elements[e];
    const int index = (e + 1 == elements.size()) ? -1 : int(e);
    for (uint32_t b = 0; b < test.blocks; b++) {
      const uint32_t block = element.down ? test.blocks - 1 - b : b;
      for (size_t k = 0; k < element.ops.size(); k++) {
        for (int s = 0; s < kBlockColumns; s++) {
          const int slot = element.down ? kBlockColumns - 1 - s : s;
          sequence.push_back({index, int(k), element.ops[k], block * kBlockColumns + slot});
        }
      }
    }
  }
  return sequence;
}

bool Bench::run(const Test& test) {
  std::mt19937_64 rng(test.seed);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<std::string> errors;
  auto fail = [&](const std::string& text) {
    if (errors.size() < 8) errors.push_back(text);
    else if (errors.size() == 8) errors.push_back("further errors not shown");
  };
  const int assertions_before = context_->errorCount();

  // Place the cells and build the expected list from the map and the flips together
  std::map<uint32_t, std::vector<Cell>> cells;
  std::set<std::pair<uint32_t, uint16_t>> positions;
  for (const auto& cell : test.defects.cells) {
    const uint32_t column = cell.word >> 1;
    const bool state = !cell.stuck_value;
    cells[column].push_back({line_bit(cell.pos, cell.word), cell.stuck_value, cell.weak, state});
    positions.insert({cell.word, cell.pos});
  }
  for (const auto& flip : test.flips) {
    const bool data = flip.bit < kDataBits;
    const uint32_t word = flip.column * 2 + (data ? flip.bit / 256 : (flip.bit - kDataBits) / kWordSideband);
    const uint16_t pos = data ? flip.bit % 256 : 256 + (flip.bit - kDataBits) % kWordSideband;
    positions.insert({word, pos});
  }
  lk::DefectMap merged;
  for (const auto& p : positions) {
    merged.cells.push_back({p.first, p.second, false, false});
  }
  bool list_overflowed = false;
  const std::vector<lk::ErasureRecord> expected_list =
      lk::erasure_list(merged, lk::kRegionWords, list_overflowed);
  std::set<uint32_t> element_failing_columns;

  const std::vector<Expected> sequence = march_sequence(test);
  const int64_t watchdog = int64_t(sequence.size()) * 8 + 20000;

  // Program the engine
  reset();
  top_->pc_i = test.pc;
  top_->region_i = test.region;
  top_->num_elements_i = test.elements.size();
  top_->background_i = test.background;
  top_->last_block_i = test.blocks - 1;
  uint32_t down = 0;
  uint32_t num_ops = 0;
  for (int w = 0; w < 3; w++) top_->element_ops_i[w] = 0;
  for (size_t e = 0; e < test.elements.size(); e++) {
    if (test.elements[e].down) down |= 1u << e;
    num_ops |= uint32_t(test.elements[e].ops.size()) << (3 * e);
    for (size_t k = 0; k < test.elements[e].ops.size(); k++) {
      const int bit = int(e * 6 + k) * 2;
      top_->element_ops_i[bit / 32] |= uint32_t(test.elements[e].ops[k]) << (bit % 32);
    }
  }
  top_->element_down_i = down;
  top_->element_num_ops_i = num_ops;
  top_->start_i = 1;
  tick();
  top_->start_i = 0;

  struct Response {
    int64_t time;
    uint32_t addr;
    int tag;
    Line data;
  };
  std::map<uint32_t, Line> memory;
  std::deque<Response> responses;
  std::vector<lk::ErasureRecord> records;
  size_t issued = 0;
  size_t reordered = 0;
  int64_t last_response = 0;
  int64_t cycle = 0;
  bool done = false;
  bool draining = false;

  while (!done && cycle < watchdog) {
    // Drive ready and at most one response
    top_->req_ready_i = unit(rng) < test.ready;
    top_->rsp_valid_i = 0;
    size_t due = 0;
    for (const auto& rsp : responses) due += rsp.time <= cycle;
    // Release held responses also when the engine stops requesting, because it can wait for one of them
    if (due >= test.hold || issued == sequence.size() || !top_->req_valid_o) draining = true;
    if (due == 0) draining = false;
    const bool released = test.hold == 0 || draining;
    // Pick the oldest due response, or with reordering any due one that no older response to its line
    // holds back
    size_t pick = responses.size();
    if (released) {
      std::vector<size_t> ready;
      std::set<uint32_t> blocked;
      for (size_t i = 0; i < responses.size(); i++) {
        const bool free = !blocked.count(responses[i].addr);
        blocked.insert(responses[i].addr);
        if (!free || responses[i].time > cycle) {
          if (!test.reorder) break;
          continue;
        }
        ready.push_back(i);
        if (!test.reorder) break;
      }
      if (!ready.empty()) pick = ready[rng() % ready.size()];
    }
    if (pick < responses.size()) {
      const Response rsp = responses[pick];
      top_->rsp_valid_i = 1;
      top_->rsp_pc_i = test.pc;
      top_->rsp_kind_i = kRawRead;
      top_->rsp_tag_i = rsp.tag;
      top_->rsp_addr_i = rsp.addr;
      for (int w = 0; w < 16; w++) top_->rsp_data_i[w] = uint32_t(rsp.data.lane[w / 2] >> (32 * (w % 2)));
      top_->rsp_sideband_i = rsp.data.lane[8];
      if (pick != 0) reordered++;
      responses.erase(responses.begin() + pick);
    } else if (unit(rng) < test.noise) {
      // Scrub responses of the tested PC and raw reads of the other PC must be ignored
      const bool scrub = unit(rng) < 0.5;
      top_->rsp_valid_i = 1;
      top_->rsp_pc_i = scrub ? test.pc : (test.pc + 1) % kPcs;
      top_->rsp_kind_i = scrub ? kScrub : kRawRead;
      top_->rsp_tag_i = (scrub ? kScrubSlot : kDefectSlot) << 3;
      top_->rsp_addr_i = uint32_t(rng()) & 0xFFFFFF;
      for (int w = 0; w < 16; w++) top_->rsp_data_i[w] = uint32_t(rng());
      top_->rsp_sideband_i = rng();
    }

    top_->clk_i = 0;
    top_->eval();

    // Check and carry out a request taken at this edge
    if (top_->req_valid_o && top_->req_ready_i) {
      if (issued >= sequence.size()) {
        fail("request past the end of the march at cycle " + std::to_string(cycle));
      } else {
        const Expected& want = sequence[issued];
        const bool read = want.op == R0 || want.op == R1;
        const uint32_t addr = (uint32_t(test.region) << 14) | want.column;
        const uint64_t pattern = test.background ^ ((want.op & 1) ? ~uint64_t(0) : 0);
        char text[160];
        if (int(top_->req_kind_o) != (read ? kRawRead : kRawWrite) || top_->req_addr_o != addr ||
            int(top_->req_pc_o) != test.pc || int(top_->req_buf_idx_o) != kDefectBuf ||
            (int(top_->req_tag_o) >> 3) != kDefectSlot) {
          snprintf(text, sizeof(text),
                   "request %zu: kind %d addr %06x pc %d buf %d tag %02x, expected kind %d addr %06x", issued,
                   int(top_->req_kind_o), top_->req_addr_o, int(top_->req_pc_o), int(top_->req_buf_idx_o),
                   int(top_->req_tag_o), read ? kRawRead : kRawWrite, addr);
          fail(text);
        }
        Line line;
        for (int w = 0; w < 8; w++) line.lane[w] = pattern;
        line.lane[8] = pattern;
        auto found = cells.find(want.column);
        if (read) {
          Line data = memory.count(want.column) ? memory[want.column] : Line();
          if (found != cells.end()) {
            for (const Cell& cell : found->second) data.set(cell.bit, cell.weak ? cell.state : cell.value);
          }
          for (const Flip& flip : test.flips) {
            if (flip.element == want.element && flip.op == want.op_index && flip.column == want.column) {
              data.set(flip.bit, !data.bit(flip.bit));
            }
          }
          bool differs = false;
          for (int w = 0; w < 9; w++) differs |= data.lane[w] != pattern;
          if (differs && want.element >= 0) element_failing_columns.insert(want.column);
          const int64_t spread = test.delay_span ? int64_t(rng() % (test.delay_span + 1)) : 0;
          const int64_t delay = test.delay_min + spread;
          const int64_t time = test.reorder ? cycle + 1 + delay : std::max(last_response + 1, cycle + 1 + delay);
          last_response = time;
          responses.push_back({time, addr, int(top_->req_tag_o), data});
        } else {
          bool written_ok = true;
          for (int w = 0; w < 16; w++) {
            written_ok &= top_->req_data_o[w] == uint32_t(pattern >> (32 * (w % 2)));
          }
          written_ok &= top_->req_sideband_o == pattern;
          if (!written_ok) fail("request " + std::to_string(issued) + ": write data is not the background");
          if (found != cells.end()) {
            for (Cell& cell : found->second) {
              bool next = line.bit(cell.bit);
              if (cell.weak) {
                if (cell.state == cell.value && next != cell.value) next = cell.value;
                cell.state = next;
              } else {
                next = cell.value;
              }
              line.set(cell.bit, next);
            }
          }
          memory[want.column] = line;
        }
      }
      issued++;
    }

    // Collect a record presented in this cycle
    if (top_->rec_valid_o) {
      lk::ErasureRecord rec;
      rec.word = top_->rec_word_o;
      rec.count = top_->rec_count_o;
      for (int k = 0; k < 4; k++) rec.pos[k] = uint16_t((top_->rec_pos_o >> (9 * k)) & 0x1FF);
      records.push_back(rec);
    }
    if (top_->done_o) done = true;

    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(2);
    cycle++;
  }

  // Completion, counts and records
  if (!done) fail("no done within " + std::to_string(watchdog) + " cycles");
  if (issued != sequence.size()) {
    fail("issued " + std::to_string(issued) + " requests, expected " + std::to_string(sequence.size()));
  }
  if (!responses.empty()) fail(std::to_string(responses.size()) + " responses not delivered");
  if (test.reorder && reordered == 0) fail("no response was returned out of order");
  tick();
  if (top_->busy_o) fail("busy after done");
  if (top_->fail_words_o != records.size()) {
    fail("fail_words_o " + std::to_string(top_->fail_words_o) + " with " + std::to_string(records.size()) +
         " records");
  }
  // Only the programmed elements fill the store
  const bool expect_overflow = element_failing_columns.size() > size_t(kFailDepth);
  if (bool(top_->overflow_o) != expect_overflow) {
    fail(std::string("overflow_o ") + (top_->overflow_o ? "set" : "clear") + " with " +
         std::to_string(element_failing_columns.size()) + " columns failing in the elements");
  }
  if (records.size() != expected_list.size()) {
    fail("records " + std::to_string(records.size()) + ", expected " + std::to_string(expected_list.size()));
  }
  for (size_t i = 0; i < std::min(records.size(), expected_list.size()); i++) {
    const auto& got = records[i];
    const auto& want = expected_list[i];
    if (got.word != want.word || got.count != want.count || got.pos != want.pos) {
      char text[200];
      snprintf(text, sizeof(text),
               "record %zu: word %u count %d pos %u %u %u %u, expected word %u count %d pos %u %u %u %u", i,
               got.word, got.count, got.pos[0], got.pos[1], got.pos[2], got.pos[3], want.word, want.count,
               want.pos[0], want.pos[1], want.pos[2], want.pos[3]);
      fail(text);
    }
  }
  const int assertions = context_->errorCount() - assertions_before;
  if (assertions != 0) fail(std::to_string(assertions) + " RTL assertion failures");

  const bool ok = errors.empty();
  printf("march: %-44s %s  columns %u, requests %zu, records %zu, cycles %u", test.name.c_str(),
         ok ? "pass" : "FAIL", test.blocks * kBlockColumns, issued, records.size(), top_->cycles_o);
  if (test.report_rate) printf(", requests per cycle %.3f", double(issued) / double(top_->cycles_o));
  if (test.reorder) printf(", out of order %zu", reordered);
  printf("\n");
  for (const auto& text : errors) printf("march:   %s\n", text.c_str());
  fflush(stdout);
  (ok ? passed : failed)++;
  if (!ok) stop_here();
  return ok;
}

lk::DefectMap cells_of(std::vector<lk::DefectMap::Cell> list) {
  std::sort(list.begin(), list.end(), [](const auto& a, const auto& b) {
    return a.word != b.word ? a.word < b.word : a.pos < b.pos;
  });
  lk::DefectMap map;
  map.cells = list;
  return map;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i + 1 < argc; i++) {
    if (!strcmp(argv[i], "--seed")) seed = strtoull(argv[i + 1], nullptr, 0);
  }
  Bench bench(argc, argv);
  std::vector<Test> tests;
  const uint32_t last_word = 16 * kBlockColumns * 2 - 1;

  // Directed cases on 16 blocks
  auto directed = [&](const std::string& name, std::vector<Element> elements, uint64_t background,
                      std::vector<lk::DefectMap::Cell> list) {
    Test test;
    test.name = name;
    test.elements = std::move(elements);
    test.background = background;
    test.defects = cells_of(std::move(list));
    test.seed = seed + tests.size();
    tests.push_back(test);
    return &tests.back();
  };
  directed("no defect, scan only", {}, 0, {});
  directed("no defect, March C-", march_c_minus(), 0x0123456789ABCDEFull, {});
  directed("one stuck-at-0 data bit", march_c_minus(), ~uint64_t(0), {{77, 100, false, false}});
  directed("one stuck-at-1 data bit", {}, 0, {{140, 255, true, false}});
  directed("one stuck sideband bit", march_c_minus(), 0x5555AAAA5555AAAAull, {{201, 261, true, false}});
  directed("five failing bits in one word", {}, 0xF0F0F0F0F0F0F0F0ull,
           {{9, 3, true, false}, {9, 40, false, false}, {9, 199, true, false}, {9, 256, false, false},
            {9, 287, true, false}});
  directed("eight failing bits saturate at 7", march_c_minus(), 0,
           {{300, 1, true, false},
            {300, 2, false, false},
            {300, 90, true, false},
            {300, 91, false, false},
            {300, 180, true, false},
            {300, 260, false, false},
            {300, 270, true, false},
            {300, 280, false, false}});
  directed("first and last column, both directions", march_c_minus(), 0x00FF00FF00FF00FFull,
           {{0, 0, true, false}, {1, 287, false, false}, {last_word - 1, 12, false, false},
            {last_word, 286, true, false}});
  directed("down elements only", {{true, {W1}}, {true, {R1, W0, R0}}}, 0xDEADBEEFCAFEF00Dull,
           {{64, 5, false, false}, {65, 260, true, false}, {400, 128, true, false}});
  directed("up elements, six operations", {{false, {W0, R0, W1, R1, W0, R0}}}, 0x8000000000000001ull,
           {{31, 31, true, false}, {480, 200, false, false}});
  directed("both words of one column", {}, 0, {{222, 7, true, false}, {223, 7, false, false}});
  directed("weak cells of both kinds under March C-", march_c_minus(), 0x3C3C3C3C3C3C3C3Cull,
           {{12, 17, true, true}, {13, 270, false, true}, {96, 250, true, true}, {97, 1, false, true}});

  // A failure seen only by a programmed element, and one seen only by the scan's first read
  {
    Test* test = directed("failures seen by one read only", march_c_minus(), 0x1111222233334444ull,
                          {{20, 8, true, false}});
    test->flips = {{1, 0, 10, 9}, {3, 0, 255, 575}, {-1, 1, 40, 300}};
  }
  // Last column read by the up element and then the down element in consecutive responses, once with
  // its store entry already made and once making it with the first of the two reads
  {
    Test* test = directed("same column in consecutive reads, old entry", march_c_minus(), 0,
                          {{last_word, 100, true, false}});
    test->flips = {{2, 0, 255, 3}, {3, 0, 255, 4}};
    test->hold = 24;
    test = directed("same column in consecutive reads, new entry", march_c_minus(), 0, {});
    test->flips = {{2, 0, 255, 3}, {3, 0, 255, 4}};
    test->hold = 24;
  }
  // Backpressure, random delay and responses of others
  for (int k = 0; k < 3; k++) {
    Test* test = directed("stuck cells under backpressure " + std::to_string(k), march_c_minus(),
                          0x0F0F0F0F0F0F0F0Full,
                          {{5, 5, true, false},
                           {70, 280, false, false},
                           {71, 0, true, false},
                           {500, 143, false, false}});
    test->ready = 0.3 + 0.3 * k;
    test->delay_min = 4;
    test->delay_span = 40 + 20 * k;
    test->noise = 0.2;
    test->hold = 8 * k;
  }
  for (int k = 0; k < 3; k++) {
    Test* test = directed("stuck cells, responses out of order " + std::to_string(k), march_c_minus(),
                          0xA5A5A5A55A5A5A5Aull,
                          {{0, 9, false, false},
                           {33, 270, true, false},
                           {34, 12, false, false},
                           {35, 13, true, false},
                           {260, 44, true, false},
                           {last_word, 287, false, false}});
    test->ready = 0.4 + 0.3 * k;
    test->delay_min = 2;
    test->delay_span = 30 + 40 * k;
    test->noise = 0.1;
    test->hold = 4 * k;
    test->reorder = true;
  }
  {
    Test* test = directed("failures seen by one read, out of order", march_c_minus(), 0x0F1E2D3C4B5A6978ull,
                          {{20, 8, true, false}, {21, 270, false, true}});
    test->flips = {{1, 0, 10, 9}, {3, 0, 255, 575}, {-1, 1, 40, 300}, {-1, 1, 41, 0}, {2, 0, 255, 3}};
    test->delay_min = 1;
    test->delay_span = 50;
    test->reorder = true;
  }

  // Drawn maps at 1e-5 and 1e-4 on shortened regions
  const double bers[] = {1e-5, 1e-4};
  for (double ber : bers) {
    for (int k = 0; k < 4; k++) {
      Test test;
      const uint64_t draw_seed = seed * 1000 + k + (ber > 5e-5 ? 500 : 0);
      std::mt19937_64 rng(draw_seed);
      test.name = std::string("drawn map, ber ") + (ber > 5e-5 ? "1e-4" : "1e-5") + ", seed " +
                  std::to_string(draw_seed);
      test.blocks = 64 + 64 * k;
      test.elements = march_c_minus();
      test.background = rng();
      test.defects = lk::draw_defects(draw_seed, ber, test.blocks * kBlockColumns * 2, 0.2);
      test.ready = 0.5 + 0.5 * double(rng() % 1000) / 1000.0;
      test.delay_min = 2;
      test.delay_span = 60;
      test.noise = 0.05;
      test.seed = draw_seed;
      test.pc = k & 1;
      test.region = int(rng() % 1024);
      test.reorder = (k & 1) != 0;
      if (test.reorder) test.name += ", out of order";
      tests.push_back(test);
    }
  }

  // Random element lists on stuck cells, which the scan finds whatever the list does
  for (int k = 0; k < 4; k++) {
    Test test;
    const uint64_t draw_seed = seed * 1000 + 900 + k;
    std::mt19937_64 rng(draw_seed);
    test.name = "random list, seed " + std::to_string(draw_seed);
    test.blocks = 32;
    // Start with a write, and read back only the value last written
    const int count = 1 + int(rng() % 8);
    int value = 0;
    for (int e = 0; e < count; e++) {
      Element element{bool(rng() & 1), {}};
      const int ops = 1 + int(rng() % 6);
      for (int o = 0; o < ops; o++) {
        if ((o == 0 && e == 0) || (rng() & 1)) {
          value = int(rng() & 1);
          element.ops.push_back(Op(value));
        } else {
          element.ops.push_back(Op(2 + value));
        }
      }
      test.elements.push_back(element);
    }
    test.background = rng();
    test.defects = lk::draw_defects(draw_seed, 1e-4, test.blocks * kBlockColumns * 2, 0.0);
    test.ready = 0.7;
    test.delay_span = 30;
    test.reorder = (k & 1) != 0;
    if (test.reorder) test.name += ", out of order";
    test.seed = draw_seed;
    tests.push_back(test);
  }

  // Whole region at full rate and at the PC's rate, with a fill-store overflow at 1e-4
  {
    Test test;
    test.name = "full region, ber 1e-5, port always ready";
    test.blocks = kRegionBlocks;
    test.elements = march_c_minus();
    test.background = 0x6996966996696996ull;
    test.defects = lk::draw_defects(seed * 77, 1e-5, kRegionBlocks * kBlockColumns * 2, 0.2);
    test.delay_min = 24;
    test.seed = seed * 77;
    test.report_rate = true;
    tests.push_back(test);
    test.name = "full region, ber 1e-4, ready 0.5";
    test.defects = lk::draw_defects(seed * 78, 1e-4, kRegionBlocks * kBlockColumns * 2, 0.2);
    test.ready = 0.5;
    test.delay_min = 8;
    test.delay_span = 40;
    test.seed = seed * 78;
    tests.push_back(test);
    test.name = "full region, response latency 64";
    test.delay_min = 64;
    test.defects = lk::DefectMap();
    test.ready = 1.0;
    test.delay_span = 0;
    tests.push_back(test);
    test.name = "full region, ber 1e-4, out of order, latency 8 to 72";
    test.defects = lk::draw_defects(seed * 79, 1e-4, kRegionBlocks * kBlockColumns * 2, 0.2);
    test.delay_min = 8;
    test.delay_span = 64;
    test.reorder = true;
    test.seed = seed * 79;
    tests.push_back(test);
    test.reorder = false;
    test.name = "full region, scan only, port always ready";
    test.elements.clear();
    test.defects = lk::DefectMap();
    test.ready = 1.0;
    test.delay_min = 24;
    test.delay_span = 0;
    tests.push_back(test);
  }

  // Zero fill of regions with and without a slot, at full rate and under backpressure
  std::vector<FillTest> fills;
  {
    FillTest fill;
    fill.name = "zero fill, profile 0 region, no slot";
    fill.region = 17;
    fill.carve_k = 64;
    fills.push_back(fill);
    fill.name = "zero fill, class 1 slot 5, K = 64";
    fill.pc = 1;
    fill.slot_class = 1;
    fill.slot = 5;
    fills.push_back(fill);
    fill.name = "zero fill, class 2 slot 6, K = 100, ready 0.5, invalidate taken late";
    fill.inval_wait = 500;
    fill.inval_hold = 40;
    fill.region = 900;
    fill.carve_k = 100;
    fill.slot_class = 2;
    fill.slot = 6;
    fill.ready = 0.5;
    fill.seed = seed * 5;
    fills.push_back(fill);
    fill.name = "zero fill, class 3 in the last region, K = 1";
    fill.pc = 0;
    fill.region = 0;
    fill.carve_k = 1;
    fill.slot_class = 3;
    fill.slot = 0;
    fill.ready = 1.0;
    fill.inval_wait = 0;
    fill.inval_hold = 1;
    fills.push_back(fill);
  }

  printf("march: %zu tests, seed %llu\n", tests.size() + fills.size(), (unsigned long long)seed);
  fflush(stdout);
  for (const Test& test : tests) bench.run(test);
  for (const FillTest& fill : fills) bench.run_fill(fill);
  lk::write_coverage("march");
  printf("march: %d passed, %d failed\n", bench.passed, bench.failed);
  return bench.failed == 0 && bench.passed == int(tests.size() + fills.size()) ? 0 : 1;
}
