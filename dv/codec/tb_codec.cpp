// OLS codec testbench
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vlk_ols_codec.h"
#include "ols_codec.h"
#include "verilated.h"
#include "../coverage/coverage.h"

using namespace ols;

namespace {

// Stop at the first failure when LK_STOP_ON_FAIL=1, as mutant runs set it
bool stop_on_fail() {
  static const bool stop = [] {
    const char* value = std::getenv("LK_STOP_ON_FAIL");
    return value != nullptr && std::strcmp(value, "1") == 0;
  }();
  return stop;
}

void stop_here() {
  if (!stop_on_fail()) return;
  std::printf("codec: stopped at the first failure\n");
  std::fflush(stdout);
  std::exit(1);
}

constexpr int kProfiles = 8;
constexpr int kLatency = 2;
constexpr int kSettleCycles = 16;
constexpr int kDrainCycles = 4;
constexpr int kReportLimit = 4;

// Bit positions of a stored column as the decoder sees it
constexpr int kSidebandBase = kLineBits;
constexpr int kSlotBase = kSidebandBase + kSidebandBits;
constexpr int kColumnBits = kSlotBase + kWords * kInlineBits;

// Status word layout of dec_status_t, ue at the top
constexpr int kStatusBits = 1 + 1 + 9 + 8 + kRows;
constexpr int kCheckFixedLsb = kRows;
constexpr int kDataFixedLsb = kCheckFixedLsb + 8;
constexpr int kCeBit = kDataFixedLsb + 9;
constexpr int kUeBit = kCeBit + 1;

using Masks = std::array<Rows128, kProfiles>;
using Rng = std::mt19937_64;

// Verilator wide ports
template <class Wide>
bool wide_get(const Wide& v, int k) {
  return (v[k >> 5] >> (k & 31)) & 1u;
}

template <class Wide>
void wide_set(Wide& v, int k, bool b) {
  const uint32_t bit = uint32_t{1} << (k & 31);
  v[k >> 5] = b ? (v[k >> 5] | bit) : (v[k >> 5] & ~bit);
}

template <int N, class Wide>
Bits<N> read_wide(const Wide& v, int lsb) {
  Bits<N> r;
  for (int k = 0; k < N; k++) r.set(k, wide_get(v, lsb + k));
  return r;
}

template <int N, class Wide>
void write_wide(Wide& v, int lsb, const Bits<N>& b) {
  for (int k = 0; k < N; k++) wide_set(v, lsb + k, b.get(k));
}

unsigned read_field(const Bits<kStatusBits>& s, int lsb, int width) {
  unsigned value = 0;
  for (int k = 0; k < width; k++) value |= unsigned{s.get(lsb + k)} << k;
  return value;
}

template <int N>
Bits<N> random_bits(Rng& rng) {
  Bits<N> b;
  for (auto& x : b.w) x = rng();
  for (int k = N; k < 64 * Bits<N>::kLimbs; k++) b.w[k >> 6] &= ~(uint64_t{1} << (k & 63));
  return b;
}

bool chance(Rng& rng, double p) { return std::uniform_real_distribution<>(0, 1)(rng) < p; }

int pick(Rng& rng, int lo, int hi) { return std::uniform_int_distribution<>(lo, hi)(rng); }

// First few differing bit positions of two vectors
template <int N>
std::string diff_text(const Bits<N>& expected, const Bits<N>& seen) {
  std::string s;
  int shown = 0;
  int total = 0;
  for (int k = 0; k < N; k++) {
    if (expected.get(k) == seen.get(k)) continue;
    total++;
    if (shown < 8) {
      s += (shown ? "," : "") + std::to_string(k) + (expected.get(k) ? "(exp 1)" : "(exp 0)");
      shown++;
    }
  }
  return std::to_string(total) + " bits differ at " + s + (total > shown ? ",..." : "");
}

const char* mode_name(Mode mode) {
  switch (mode) {
    case Mode::kData:
      return "DATA";
    case Mode::kCcol:
      return "CCOL";
    default:
      return "RAW";
  }
}

// One column sent through encoder and decoder
struct Plan {
  bool valid = false;
  Mode mode = Mode::kData;
  int profile = 0;
  std::array<bool, kWords> poison{};
  Data512 data;
  Sideband64 sideband;
  uint8_t user = 0;
  Mode dec_mode = Mode::kData;
  int dec_profile = 0;
  std::vector<int> errors;
  bool expect_exact = false;
  bool expect_ue = false;
  bool reset = false;
};

// A run of columns under one set of profile masks
struct Segment {
  Masks masks;
  std::vector<Plan> plans;
};

struct Group {
  std::string name;
  uint64_t seed = 0;
  std::vector<Segment> segments;
};

// Mask builders
Masks default_masks() {
  Masks m;
  for (auto& mask : m) mask = profile0_mask();
  m[7] = profile7_mask();
  return m;
}

Rows128 random_mask(Rng& rng, double density, bool random_base) {
  Rows128 mask;
  for (int r = 0; r < kRows; r++) {
    if (r < kBaseRows)
      mask.set(r, random_base ? chance(rng, density) : true);
    else
      mask.set(r, chance(rng, density));
  }
  return mask;
}

// Whole groups plus a sprinkle of single rows, so every bit has at least `groups` rows
Rows128 group_mask(Rng& rng, int groups, double extra) {
  std::vector<int> order = {0, 1, 2, 3, 4, 5, 6, 7};
  std::shuffle(order.begin(), order.end(), rng);
  Rows128 mask;
  for (int g = 0; g < groups; g++)
    for (int s = 0; s < kM; s++) mask.set(kM * order[g] + s, true);
  for (int r = 0; r < kRows; r++)
    if (chance(rng, extra)) mask.set(r, true);
  return mask;
}

Rows128 inline_count_mask(Rng& rng, int count, bool random_base) {
  Rows128 mask;
  for (int r = 0; r < kBaseRows; r++) mask.set(r, random_base ? chance(rng, 0.5) : true);
  std::vector<int> rows;
  for (int r = kBaseRows; r < kRows; r++) rows.push_back(r);
  std::shuffle(rows.begin(), rows.end(), rng);
  for (int k = 0; k < count; k++) mask.set(rows[k], true);
  return mask;
}

// Stored positions of one word, by kind
enum Region { kDataRegion = 1, kSidebandRegion = 2, kSlotRegion = 4, kAllRegions = 7 };

std::vector<int> stored_positions(Mode mode, const Rows128& mask, int word, int regions) {
  std::vector<int> pos;
  if (mode == Mode::kCcol) {
    if (regions & kDataRegion)
      for (int b = 0; b < kWordBits; b++) pos.push_back(b);
    if (regions & kSidebandRegion)
      for (int r = 0; r < kBaseRows; r++) pos.push_back(kSidebandBase + r);
    if (regions & kSlotRegion)
      for (int r = kBaseRows; r < kRows; r++) pos.push_back(kWordBits - kBaseRows + r);
    return pos;
  }
  if (regions & kDataRegion)
    for (int b = 0; b < kWordBits; b++) pos.push_back(kWordBits * word + b);
  if (regions & kSidebandRegion)
    for (int r = 0; r < kBaseRows; r++) pos.push_back(kSidebandBase + kBaseRows * word + r);
  if (regions & kSlotRegion)
    for (int k = 0; k < slot_class_bits(slot_class(mask)); k++)
      pos.push_back(kSlotBase + kInlineBits * word + k);
  return pos;
}

std::vector<int> draw_errors(Rng& rng, std::vector<int> pos, int count) {
  std::shuffle(pos.begin(), pos.end(), rng);
  if (count > static_cast<int>(pos.size())) count = pos.size();
  return std::vector<int>(pos.begin(), pos.begin() + count);
}

Plan random_plan(Rng& rng, Mode mode, int profile) {
  Plan p;
  p.valid = true;
  p.mode = mode;
  p.profile = profile;
  p.data = random_bits<kLineBits>(rng);
  p.sideband = random_bits<kSidebandBits>(rng);
  p.user = rng() & 0xff;
  p.dec_mode = mode;
  p.dec_profile = profile;
  return p;
}

// Idle slots before a column, each drawn with probability gap_rate
void push(Segment& segment, Rng& rng, Plan p, double gap_rate) {
  while (chance(rng, gap_rate)) segment.plans.push_back(Plan{});
  segment.plans.push_back(std::move(p));
}

// Error counts per word, relative to the guaranteed correction
enum class Count { kWithin, kBeyond, kAny };

int guaranteed_for(const Plan& p, const Rows128& mask) {
  return p.dec_mode == Mode::kCcol ? guaranteed_correction(profile7_mask())
                                   : guaranteed_correction(mask);
}

void add_errors(Plan& p, Rng& rng, const Masks& masks, int regions, Count count) {
  const Rows128& mask = masks[p.dec_profile];
  const int t = guaranteed_for(p, mask);
  const int words = p.mode == Mode::kCcol ? 1 : kWords;
  for (int w = 0; w < words; w++) {
    int n;
    if (count == Count::kWithin)
      n = chance(rng, 0.5) ? t : pick(rng, 0, t);
    else if (count == Count::kBeyond)
      n = pick(rng, t + 1, t + 6);
    else
      n = pick(rng, 0, 10);
    const auto drawn = draw_errors(rng, stored_positions(p.mode, mask, w, regions), n);
    p.errors.insert(p.errors.end(), drawn.begin(), drawn.end());
  }
  if (count == Count::kWithin) p.expect_exact = true;
}

// Errors piled onto the data bits of one enabled row, which can mislead the voters
void add_row_cluster(Plan& p, Rng& rng, const Masks& masks) {
  const Rows128 mask = p.mode == Mode::kCcol ? profile7_mask() : masks[p.dec_profile];
  std::vector<int> rows;
  for (int r = 0; r < kRows; r++)
    if (mask.get(r)) rows.push_back(r);
  if (rows.empty()) return;
  const int row = rows[pick(rng, 0, rows.size() - 1)];
  const int word = p.mode == Mode::kCcol ? 0 : pick(rng, 0, kWords - 1);
  std::vector<int> bits;
  for (int b = 0; b < kWordBits; b++)
    if (h_bit(row, b)) bits.push_back(kWordBits * word + b);
  const int t = guaranteed_for(p, mask);
  const auto drawn = draw_errors(rng, bits, pick(rng, t + 1, kM));
  p.errors.insert(p.errors.end(), drawn.begin(), drawn.end());
}

class Bench {
 public:
  Bench() : dut_(new Vlk_ols_codec(&ctx_)), idle_rng_(0x1d1e) {
    // Count assertion failures instead of stopping at the first one
    ctx_.errorLimit(stop_on_fail() ? 1 : 1 << 30);
    ctx_.fatalOnError(stop_on_fail());
    ctx_.assertOn(false);
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    ctx_.assertOn(true);
    drive_idle_enc();
    drive_idle_dec();
    for (int c = 0; c < 4; c++) {
      dut_->clk_i = 0;
      dut_->eval();
      dut_->clk_i = 1;
      dut_->eval();
    }
    dut_->rst_ni = 1;
  }

  ~Bench() { dut_->final(); }

  int assertion_errors() const { return ctx_.errorCount(); }

  struct Stats {
    int columns = 0;
    int mismatches = 0;
    int error_words = 0;
    int ce_words = 0;
    int ue_words = 0;
  };

  Stats run(const Group& group) {
    group_ = &group;
    stats_ = Stats{};
    reported_ = 0;
    for (segment_ = 0; segment_ < static_cast<int>(group.segments.size()); segment_++)
      run_segment(group.segments[segment_]);
    return stats_;
  }

 private:
  // Expected contents of one decoder pipeline stage
  struct Stage {
    const Plan* plan;
    Stored column;
    uint8_t user;
  };

  void run_segment(const Segment& segment) {
    for (int p = 0; p < kProfiles; p++)
      write_wide(dut_->profile_mask_i, kRows * p, segment.masks[p]);
    masks_ = segment.masks;

    // Hold columns back after new masks, because the codec rebuilds its tables over several cycles
    std::vector<Plan> schedule(kSettleCycles);
    schedule.insert(schedule.end(), segment.plans.begin(), segment.plans.end());
    schedule.resize(schedule.size() + kDrainCycles);

    static const Plan idle;
    std::array<const Plan*, kLatency> enc_pipe;
    std::array<Stage, kLatency> dec_pipe;
    enc_pipe.fill(&idle);
    dec_pipe.fill(Stage{&idle, {}, 0});

    for (size_t c = 0; c < schedule.size(); c++) {
      const Plan& now = schedule[c];

      // Reset empties both pipelines at once
      dut_->rst_ni = !now.reset;
      if (now.reset) {
        enc_pipe.fill(&idle);
        dec_pipe.fill(Stage{&idle, {}, 0});
      }
      if (now.valid)
        drive_enc(now);
      else
        drive_idle_enc();
      dut_->clk_i = 0;
      dut_->eval();

      // Encoder output of the column sent two cycles ago
      const Plan& enc = *enc_pipe[kLatency - 1];
      bool bad = false;
      if (dut_->enc_valid_o != enc.valid)
        bad |= report(enc, c, "enc_valid_o",
                      "expected " + std::to_string(enc.valid) + " seen " +
                          std::to_string(dut_->enc_valid_o));
      const Stored seen_enc = read_enc();
      if (enc.valid) bad |= check_enc(enc, seen_enc, c);

      // Decoder input, with the planned errors
      Stage entering{&idle, {}, 0};
      if (enc.valid) {
        entering = Stage{&enc, seen_enc, dut_->enc_user_o};
        for (int pos : enc.errors) flip(entering.column, pos);
        drive_dec(enc, entering.column, entering.user);
      } else {
        drive_idle_dec();
      }
      dut_->eval();

      // Decoder output of the column sent two cycles ago
      const Stage& dec = dec_pipe[kLatency - 1];
      if (dut_->dec_valid_o != dec.plan->valid)
        bad |= report(*dec.plan, c, "dec_valid_o",
                      "expected " + std::to_string(dec.plan->valid) + " seen " +
                          std::to_string(dut_->dec_valid_o));
      if (dec.plan->valid) {
        bad |= check_dec(*dec.plan, dec.column, dec.user, c);
        if (++stats_.columns % 5000 == 0)
          std::printf("  %s: %d columns\n", group_->name.c_str(), stats_.columns);
      }
      if (bad) {
        stats_.mismatches++;
        stop_here();
      }

      dut_->clk_i = 1;
      dut_->eval();

      // Advance the expected pipelines
      if (!now.reset) {
        for (int k = kLatency - 1; k > 0; k--) {
          enc_pipe[k] = enc_pipe[k - 1];
          dec_pipe[k] = dec_pipe[k - 1];
        }
        enc_pipe[0] = now.valid ? &now : &idle;
        dec_pipe[0] = entering;
      }
    }
    dut_->rst_ni = 1;
  }

  void drive_enc(const Plan& p) {
    dut_->enc_valid_i = 1;
    dut_->enc_mode_i = static_cast<int>(p.mode);
    dut_->enc_profile_i = p.profile;
    dut_->enc_poison_i = p.poison[0] | (p.poison[1] << 1);
    write_wide(dut_->enc_data_i, 0, p.data);
    dut_->enc_sideband_i = p.sideband.w[0];
    dut_->enc_user_i = p.user;
  }

  // Idle slots carry noise so that nothing leaks through without valid
  void drive_idle_enc() {
    dut_->enc_valid_i = 0;
    dut_->enc_mode_i = idle_rng_() % 3;
    dut_->enc_profile_i = idle_rng_() % kProfiles;
    dut_->enc_poison_i = idle_rng_() & 3;
    write_wide(dut_->enc_data_i, 0, random_bits<kLineBits>(idle_rng_));
    dut_->enc_sideband_i = idle_rng_();
    dut_->enc_user_i = idle_rng_() & 0xff;
  }

  void drive_dec(const Plan& p, const Stored& column, uint8_t user) {
    dut_->dec_valid_i = 1;
    dut_->dec_mode_i = static_cast<int>(p.dec_mode);
    dut_->dec_profile_i = p.dec_profile;
    write_wide(dut_->dec_data_i, 0, column.data);
    dut_->dec_sideband_i = column.sideband.w[0];
    for (int w = 0; w < kWords; w++) write_wide(dut_->dec_slot_i, kInlineBits * w, column.slot[w]);
    dut_->dec_user_i = user;
  }

  void drive_idle_dec() {
    dut_->dec_valid_i = 0;
    dut_->dec_mode_i = idle_rng_() % 3;
    dut_->dec_profile_i = idle_rng_() % kProfiles;
    write_wide(dut_->dec_data_i, 0, random_bits<kLineBits>(idle_rng_));
    dut_->dec_sideband_i = idle_rng_();
    for (int w = 0; w < kWords; w++)
      write_wide(dut_->dec_slot_i, kInlineBits * w, random_bits<kInlineBits>(idle_rng_));
    dut_->dec_user_i = idle_rng_() & 0xff;
  }

  Stored read_enc() {
    Stored s;
    s.data = read_wide<kLineBits>(dut_->enc_data_o, 0);
    s.sideband.w[0] = dut_->enc_sideband_o;
    for (int w = 0; w < kWords; w++)
      s.slot[w] = read_wide<kInlineBits>(dut_->enc_slot_o, kInlineBits * w);
    return s;
  }

  static void flip(Stored& s, int pos) {
    if (pos < kSidebandBase)
      s.data.flip(pos);
    else if (pos < kSlotBase)
      s.sideband.flip(pos - kSidebandBase);
    else
      s.slot[(pos - kSlotBase) / kInlineBits].flip((pos - kSlotBase) % kInlineBits);
  }

  template <int N>
  bool compare(const Plan& p, size_t c, const std::string& field, const Bits<N>& expected,
               const Bits<N>& seen) {
    if (expected == seen) return false;
    return report(p, c, field, diff_text(expected, seen));
  }

  bool compare(const Plan& p, size_t c, const std::string& field, unsigned expected,
               unsigned seen) {
    if (expected == seen) return false;
    return report(p, c, field,
                  "expected " + std::to_string(expected) + " seen " + std::to_string(seen));
  }

  bool check_enc(const Plan& p, const Stored& seen, size_t c) {
    const Stored expected = encode(p.mode, p.data, p.sideband, masks_[p.profile], p.poison);
    bool bad = compare(p, c, "enc_user_o", p.user, dut_->enc_user_o);
    bad |= compare(p, c, "enc_data_o", expected.data, seen.data);
    bad |= compare(p, c, "enc_sideband_o", expected.sideband, seen.sideband);
    for (int w = 0; w < kWords; w++)
      bad |= compare(p, c, "enc_slot_o[" + std::to_string(w) + "]", expected.slot[w], seen.slot[w]);
    return bad;
  }

  bool check_dec(const Plan& p, const Stored& column, uint8_t user, size_t c) {
    const Result expected = decode(p.dec_mode, column, masks_[p.dec_profile]);
    bool bad = compare(p, c, "dec_user_o", user, dut_->dec_user_o);

    const Data512 data = read_wide<kLineBits>(dut_->dec_data_o, 0);
    Sideband64 sideband;
    sideband.w[0] = dut_->dec_sideband_o;
    bad |= compare(p, c, "dec_data_o", expected.data, data);
    bad |= compare(p, c, "dec_sideband_o", expected.sideband, sideband);

    // Status fields per word
    for (int w = 0; w < kWords; w++) {
      const Bits<kStatusBits> s = read_wide<kStatusBits>(dut_->dec_status_o, kStatusBits * w);
      const WordStatus& e = expected.status[w];
      const std::string word = "[" + std::to_string(w) + "]";
      const unsigned ue = s.get(kUeBit);
      bad |= compare(p, c, "ue" + word, e.ue, ue);
      bad |= compare(p, c, "ce" + word, e.ce, s.get(kCeBit));
      bad |= compare(p, c, "data_fixed" + word, e.data_fixed, read_field(s, kDataFixedLsb, 9));
      bad |= compare(p, c, "check_fixed" + word, e.check_fixed, read_field(s, kCheckFixedLsb, 8));
      bad |= compare(p, c, "syndrome" + word, e.syndrome, s.slice<kRows>(0));
      stats_.ce_words += e.ce;
      stats_.ue_words += e.ue;

      // Poisoned words are uncorrectable whatever the model says
      const bool poisoned = p.mode == Mode::kCcol ? (w == 0 && p.poison[0]) : p.poison[w];
      if (p.expect_ue && poisoned) {
        bad |= compare(p, c, "poison ue" + word, 1, ue);
        bad |= compare(p, c, "model poison ue" + word, 1, e.ue);
      }
    }
    if (!p.errors.empty()) stats_.error_words++;

    // Errors within the guaranteed correction read back as written
    if (p.expect_exact) {
      Data512 written = p.data;
      if (p.mode == Mode::kCcol) {
        written = Data512{};
        written.place(0, p.data.slice<kWordBits>(0));
      }
      bad |= compare(p, c, "read back", written, data);
      bad |= compare(p, c, "model read back", written, expected.data);
      for (int w = 0; w < kWords; w++)
        bad |= compare(p, c, "ue within T[" + std::to_string(w) + "]", 0,
                       wide_get(dut_->dec_status_o, kStatusBits * w + kUeBit));
    }
    return bad;
  }

  bool report(const Plan& p, size_t c, const std::string& field, const std::string& detail) {
    if (reported_++ >= kReportLimit) return true;
    std::string errors;
    for (int pos : p.errors) errors += (errors.empty() ? "" : ",") + std::to_string(pos);
    std::printf(
        "  MISMATCH %s seed 0x%llx mask set %d cycle %zu enc %s/%d dec %s/%d poison %d%d "
        "errors [%s]\n    dec mask %s\n    %s: %s\n",
        group_->name.c_str(), static_cast<unsigned long long>(group_->seed), segment_, c,
        mode_name(p.mode), p.profile, mode_name(p.dec_mode), p.dec_profile, p.poison[1],
        p.poison[0], errors.c_str(), masks_[p.dec_profile].hex().c_str(), field.c_str(),
        detail.c_str());
    return true;
  }

  VerilatedContext ctx_;
  std::unique_ptr<Vlk_ols_codec> dut_;
  Rng idle_rng_;
  Masks masks_;
  const Group* group_ = nullptr;
  int segment_ = 0;
  Stats stats_;
  int reported_ = 0;
};

// Test groups

Group latency_group() {
  Group g{"latency", 0x1a7e, {}};
  Rng rng(g.seed);
  Segment s{default_masks(), {}};

  // Single columns after growing gaps
  for (int gap = 0; gap <= 4; gap++) {
    for (int k = 0; k < gap; k++) s.plans.push_back(Plan{});
    s.plans.push_back(random_plan(rng, Mode::kData, 0));
  }

  // Back-to-back bursts
  for (int burst = 0; burst < 4; burst++) {
    for (int k = 0; k < 3; k++) s.plans.push_back(Plan{});
    for (int k = 0; k < 8; k++)
      s.plans.push_back(random_plan(rng, static_cast<Mode>(k % 3), (k & 1) ? 7 : 0));
  }
  g.segments.push_back(s);
  return g;
}

Group clean_group(const std::string& name, uint64_t seed, int profile, int columns) {
  Group g{name, seed, {}};
  Rng rng(seed);
  Segment s{default_masks(), {}};
  for (int k = 0; k < columns; k++) {
    Plan p = random_plan(rng, Mode::kData, profile);
    push(s, rng, p, 0.2);
  }
  g.segments.push_back(s);
  return g;
}

Group random_mask_group() {
  Group g{"random masks", 0x3a5c, {}};
  Rng rng(g.seed);
  const double densities[] = {0.05, 0.2, 0.35, 0.5, 0.65, 0.8, 0.95, 0.3};
  for (double density : densities) {
    Segment s{default_masks(), {}};
    for (int p = 1; p < 7; p++) s.masks[p] = random_mask(rng, density, false);
    for (int k = 0; k < 400; k++) push(s, rng, random_plan(rng, Mode::kData, pick(rng, 0, 7)), 0.2);
    g.segments.push_back(s);
  }
  return g;
}

Group base_disabled_group() {
  Group g{"base rows disabled", 0xba5e, {}};
  Rng rng(g.seed);

  // Corner masks: no base rows, nothing at all, one group, one row, inline only groups
  Segment corner{default_masks(), {}};
  corner.masks[1] = inline_count_mask(rng, 40, false);
  for (int r = 0; r < kBaseRows; r++) corner.masks[1].set(r, false);
  corner.masks[2] = Rows128{};
  corner.masks[3] = Rows128{};
  for (int r = 0; r < kM; r++) corner.masks[3].set(r, true);
  corner.masks[4] = Rows128{};
  corner.masks[4].set(pick(rng, 0, kRows - 1), true);
  corner.masks[5] = profile7_mask();
  for (int r = 0; r < kBaseRows; r++) corner.masks[5].set(r, false);
  corner.masks[6] = group_mask(rng, 3, 0.0);
  for (int r = 0; r < kBaseRows; r++) corner.masks[6].set(r, chance(rng, 0.5));
  g.segments.push_back(corner);

  for (int set = 0; set < 4; set++) {
    Segment s{default_masks(), {}};
    for (int p = 1; p < 7; p++) s.masks[p] = random_mask(rng, 0.2 + 0.2 * set, true);
    g.segments.push_back(s);
  }

  // Clean columns and random errors on each mask set
  for (Segment& s : g.segments) {
    for (int k = 0; k < 400; k++) {
      Plan p = random_plan(rng, Mode::kData, pick(rng, 1, 6));
      if (chance(rng, 0.5)) add_errors(p, rng, s.masks, kAllRegions, Count::kAny);
      push(s, rng, p, 0.2);
    }
  }
  return g;
}

Group slot_class_group() {
  Group g{"slot classes", 0xc1a5, {}};
  Rng rng(g.seed);
  const int counts[2][6] = {{0, 1, 32, 33, 64, 65}, {95, 96, 31, 63, 2, 80}};
  for (int set = 0; set < 2; set++) {
    Segment s{default_masks(), {}};
    for (int p = 1; p < 7; p++) s.masks[p] = inline_count_mask(rng, counts[set][p - 1], set == 1);
    for (int k = 0; k < 600; k++) {
      Plan p = random_plan(rng, Mode::kData, pick(rng, 0, 7));
      p.poison = {chance(rng, 0.2), chance(rng, 0.2)};
      p.expect_ue = true;
      push(s, rng, p, 0.2);
    }
    g.segments.push_back(s);
  }
  return g;
}

Group ccol_group() {
  Group g{"check column", 0xcc01, {}};
  Rng rng(g.seed);
  Segment s{default_masks(), {}};
  for (int p = 1; p < 7; p++) s.masks[p] = random_mask(rng, 0.4, true);
  for (int k = 0; k < 1500; k++) {
    Plan p = random_plan(rng, Mode::kCcol, pick(rng, 0, 7));
    p.poison = {false, chance(rng, 0.5)};
    push(s, rng, p, 0.2);
  }
  g.segments.push_back(s);
  return g;
}

Group poison_group() {
  Group g{"poison", 0x9015, {}};
  Rng rng(g.seed);
  for (int set = 0; set < 3; set++) {
    Segment s{default_masks(), {}};
    for (int p = 1; p < 7; p++) {
      s.masks[p] = random_mask(rng, 0.1 + 0.3 * set, set == 2);
      s.masks[p].set(pick(rng, 0, kRows - 1), true);
    }
    for (int k = 0; k < 600; k++) {
      const Mode mode = chance(rng, 0.2) ? Mode::kCcol : Mode::kData;
      Plan p = random_plan(rng, mode, pick(rng, 0, 7));
      p.poison = {chance(rng, 0.6), chance(rng, 0.6)};
      p.expect_ue = true;
      push(s, rng, p, 0.2);
    }
    g.segments.push_back(s);
  }
  return g;
}

Group raw_group() {
  Group g{"raw", 0x4a30, {}};
  Rng rng(g.seed);
  Segment s{default_masks(), {}};
  for (int p = 1; p < 7; p++) s.masks[p] = random_mask(rng, 0.5, true);
  std::vector<int> everywhere(kColumnBits);
  for (int k = 0; k < kColumnBits; k++) everywhere[k] = k;
  for (int k = 0; k < 1000; k++) {
    Plan p = random_plan(rng, Mode::kRaw, pick(rng, 0, 7));
    p.poison = {chance(rng, 0.5), chance(rng, 0.5)};
    p.errors = draw_errors(rng, everywhere, pick(rng, 0, 6));
    push(s, rng, p, 0.2);
  }
  g.segments.push_back(s);
  return g;
}

// Resets land on a full pipeline, and a column follows in the first cycle after
Group reset_group() {
  Group g{"reset under traffic", 0x4e5e, {}};
  Rng rng(g.seed);
  Segment s{default_masks(), {}};
  for (int p = 1; p < 7; p++) s.masks[p] = group_mask(rng, pick(rng, 2, 8), 0.1);
  for (int k = 0; k < 1500; k++) {
    if (k % 50 == 49) {
      Plan reset;
      reset.reset = true;
      for (int n = pick(rng, 1, 3); n > 0; n--) s.plans.push_back(reset);
    }
    const int draw = pick(rng, 0, 9);
    const Mode mode = draw < 7 ? Mode::kData : draw < 9 ? Mode::kCcol : Mode::kRaw;
    Plan p = random_plan(rng, mode, pick(rng, 0, 7));
    p.poison = {chance(rng, 0.1), chance(rng, 0.1)};
    add_errors(p, rng, s.masks, kAllRegions, Count::kAny);
    push(s, rng, p, k % 50 > 45 ? 0.0 : 0.2);
  }
  g.segments.push_back(s);
  return g;
}

// Mask sets on which every bit has at least two enabled rows
std::vector<Masks> correcting_masks(Rng& rng) {
  std::vector<Masks> sets;
  for (int set = 0; set < 3; set++) {
    Masks m = default_masks();
    for (int p = 1; p < 7; p++) m[p] = group_mask(rng, pick(rng, 2, 7), 0.05 * set);
    sets.push_back(m);
  }
  return sets;
}

Group error_group(const std::string& name, uint64_t seed, int regions, Count count,
                  double ccol_rate, double cluster_rate) {
  Group g{name, seed, {}};
  Rng rng(seed);
  for (const Masks& masks : correcting_masks(rng)) {
    Segment s{masks, {}};
    for (int k = 0; k < 800; k++) {
      const Mode mode = chance(rng, ccol_rate) ? Mode::kCcol : Mode::kData;
      int profile = pick(rng, 0, 7);
      if (regions == kSlotRegion && mode == Mode::kData)
        while (slot_class(masks[profile]) == 0) profile = pick(rng, 0, 7);
      Plan p = random_plan(rng, mode, profile);
      if (chance(rng, cluster_rate))
        add_row_cluster(p, rng, masks);
      else
        add_errors(p, rng, masks, regions, count);
      push(s, rng, p, 0.2);
    }
    g.segments.push_back(s);
  }
  return g;
}

Group soak_group() {
  Group g{"soak", 0x50a4, {}};
  Rng rng(g.seed);
  for (int set = 0; set < 6; set++) {
    Segment s{default_masks(), {}};
    for (int p = 1; p < 7; p++) {
      switch (pick(rng, 0, 2)) {
        case 0:
          s.masks[p] = random_mask(rng, 0.1 + 0.15 * pick(rng, 0, 5), chance(rng, 0.5));
          break;
        case 1:
          s.masks[p] = group_mask(rng, pick(rng, 1, 8), 0.05);
          break;
        default:
          s.masks[p] = inline_count_mask(rng, pick(rng, 0, kInlineBits), chance(rng, 0.5));
      }
    }
    for (int k = 0; k < 2000; k++) {
      const int draw = pick(rng, 0, 99);
      const Mode mode = draw < 70 ? Mode::kData : draw < 85 ? Mode::kCcol : Mode::kRaw;
      Plan p = random_plan(rng, mode, pick(rng, 0, 7));
      if (chance(rng, 0.1)) p.dec_mode = static_cast<Mode>(pick(rng, 0, 2));
      if (chance(rng, 0.15)) p.dec_profile = pick(rng, 0, 7);
      p.poison = {chance(rng, 0.1), chance(rng, 0.1)};
      if (mode == Mode::kRaw) {
        const auto positions = stored_positions(Mode::kData, s.masks[p.profile], 0, kAllRegions);
        p.errors = draw_errors(rng, positions, pick(rng, 0, 4));
      } else if (chance(rng, 0.1)) {
        add_row_cluster(p, rng, s.masks);
      } else {
        add_errors(p, rng, s.masks, kAllRegions, Count::kAny);
      }
      push(s, rng, p, 0.3);
    }
    g.segments.push_back(s);
  }
  return g;
}

// Properties of the model's own H-matrix
bool model_check() {
  bool ok = gf_pow_x(4) == 3 && gf_pow_x(5) == 6 && gf_pow_x(15) == 1;
  for (int r = 0; r < kRows; r++) ok &= h_row(r).popcount() == kM;
  for (int b = 0; b < kWordBits; b++)
    for (int group = 0; group < kGroups; group++) {
      int rows = 0;
      for (int s = 0; s < kM; s++) rows += h_bit(kM * group + s, b);
      ok &= rows == 1 && row_of(group, b) / kM == group;
    }
  for (int a = 0; a < kWordBits; a++)
    for (int b = a + 1; b < kWordBits; b++) {
      int shared = 0;
      for (int group = 0; group < kGroups; group++) shared += row_of(group, a) == row_of(group, b);
      ok &= shared <= 1;
    }
  ok &= guaranteed_correction(profile0_mask()) == 1;
  ok &= guaranteed_correction(profile7_mask()) == 4;
  ok &= slot_class(profile0_mask()) == 0 && slot_class(profile7_mask()) == 3;
  ok &= slot_row(profile0_mask(), 0) == -1 && slot_row(profile7_mask(), kInlineBits) == -1;
  for (int k = 0; k < kInlineBits; k++) ok &= slot_row(profile7_mask(), k) == kBaseRows + k;
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int passed = 0;
  int failed = 0;

  std::printf("model: H-matrix and profile properties\n");
  const bool model_ok = model_check();
  std::printf("  model: %s\n", model_ok ? "pass" : "FAIL");
  (model_ok ? passed : failed)++;
  if (!model_ok) stop_here();

  std::vector<Group> groups;
  groups.push_back(latency_group());
  groups.push_back(clean_group("profile 0", 0x9000, 0, 2000));
  groups.push_back(clean_group("profile 7", 0x9007, 7, 2000));
  groups.push_back(random_mask_group());
  groups.push_back(base_disabled_group());
  groups.push_back(slot_class_group());
  groups.push_back(ccol_group());
  groups.push_back(poison_group());
  groups.push_back(raw_group());
  groups.push_back(error_group("within T data", 0x71d0, kDataRegion, Count::kWithin, 0.2, 0));
  groups.push_back(
      error_group("within T sideband", 0x7150, kSidebandRegion, Count::kWithin, 0.2, 0));
  groups.push_back(error_group("within T slot", 0x7157, kSlotRegion, Count::kWithin, 0.2, 0));
  groups.push_back(error_group("within T mixed", 0x71a1, kAllRegions, Count::kWithin, 0.2, 0));
  groups.push_back(error_group("beyond T data", 0xb0d0, kDataRegion, Count::kBeyond, 0.2, 0));
  groups.push_back(
      error_group("beyond T sideband", 0xb050, kSidebandRegion, Count::kBeyond, 0.2, 0));
  groups.push_back(error_group("beyond T slot", 0xb057, kSlotRegion, Count::kBeyond, 0.2, 0));
  groups.push_back(error_group("beyond T mixed", 0xb0a1, kAllRegions, Count::kBeyond, 0.2, 0.25));
  groups.push_back(reset_group());
  groups.push_back(soak_group());

  Bench bench;
  for (const Group& group : groups) {
    std::printf("%s: seed 0x%llx, %zu mask sets\n", group.name.c_str(),
                static_cast<unsigned long long>(group.seed), group.segments.size());
    const Bench::Stats stats = bench.run(group);
    const bool ok = stats.mismatches == 0 && stats.columns > 0;
    std::printf("  %s: %d columns, %d with errors, %d ce words, %d ue words, %d bad cycles: %s\n",
                group.name.c_str(), stats.columns, stats.error_words, stats.ce_words,
                stats.ue_words, stats.mismatches, ok ? "pass" : "FAIL");
    (ok ? passed : failed)++;
    if (!ok) stop_here();
  }

  const int assertion_errors = bench.assertion_errors();
  std::printf("assertions: %d failed\n  assertions: %s\n", assertion_errors,
              assertion_errors ? "FAIL" : "pass");
  (assertion_errors ? failed : passed)++;

  lk::write_coverage("codec");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
