// Register port testbench
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_csr_top.h"
#include "sw/lk_hbmc_regs.h"
#include "verilated.h"
#include "../coverage/coverage.h"

#ifndef TB_NUM_PCS
#define TB_NUM_PCS 2
#endif
#ifndef TB_NUM_PORTS
#define TB_NUM_PORTS 2
#endif

namespace {

// Stop at the first failure when LK_STOP_ON_FAIL=1, as mutant runs set it
bool stop_on_fail() {
  static const bool stop = [] {
    const char* value = std::getenv("LK_STOP_ON_FAIL");
    return value != nullptr && std::strcmp(value, "1") == 0;
  }();
  return stop;
}

constexpr unsigned kPcs = TB_NUM_PCS;
constexpr unsigned kPorts = TB_NUM_PORTS;
constexpr uint64_t kSeed = 0x4C4B0001;
constexpr unsigned kLineBits = 24;
constexpr unsigned kTagBits = 6;
constexpr unsigned kMergeBits = 6;
constexpr unsigned kRows = 128;
constexpr unsigned kReqScrub = 5;
constexpr unsigned kReqMaintRead = 7;
constexpr unsigned kScrubBuffer = 39;
constexpr unsigned kDefectBuffer = 38;
constexpr unsigned kScrubSlot = 7;
constexpr unsigned kLogDepth = LK_RAS_LOG_DEPTH;
constexpr int kMaxWaits = 16;
constexpr int kTableClearCycles = 1024;

// Verilator ports are integers up to 64 bits and word arrays above
template <class T>
uint64_t get_bits(const T& v, unsigned lsb, unsigned width) {
  uint64_t r = 0;
  if constexpr (std::is_integral_v<T>) {
    r = static_cast<uint64_t>(v) >> lsb;
    if (width < 64) r &= (uint64_t{1} << width) - 1;
  } else {
    for (unsigned k = 0; k < width; k++) {
      const unsigned b = lsb + k;
      r |= uint64_t{(v[b >> 5] >> (b & 31)) & 1u} << k;
    }
  }
  return r;
}

template <class T>
void set_bits(T& v, unsigned lsb, unsigned width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t ones = width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
    const uint64_t mask = ones << lsb;
    v = static_cast<T>((static_cast<uint64_t>(v) & ~mask) | ((value << lsb) & mask));
  } else {
    for (unsigned k = 0; k < width; k++) {
      const unsigned b = lsb + k;
      const uint32_t bit = uint32_t{1} << (b & 31);
      if ((value >> k) & 1u) {
        v[b >> 5] |= bit;
      } else {
        v[b >> 5] &= ~bit;
      }
    }
  }
}

uint32_t field(uint32_t word, uint32_t mask, uint32_t shift) { return (word & mask) >> shift; }

// Timing fields in timing_t declaration order, with the default set of the interface chapter
struct TimingField {
  const char* name;
  unsigned width;
  uint32_t reg;
  uint32_t shift;
  uint32_t mask;
  uint32_t default_value;
};

const std::vector<TimingField> kTimingFields = {
    {"RCD", 6, LK_CSR_TIMING0, LK_CSR_TIMING0_RCD_SHIFT, LK_CSR_TIMING0_RCD_MASK, 7},
    {"RP", 6, LK_CSR_TIMING0, LK_CSR_TIMING0_RP_SHIFT, LK_CSR_TIMING0_RP_MASK, 7},
    {"RAS", 6, LK_CSR_TIMING0, LK_CSR_TIMING0_RAS_SHIFT, LK_CSR_TIMING0_RAS_MASK, 16},
    {"RC", 6, LK_CSR_TIMING0, LK_CSR_TIMING0_RC_SHIFT, LK_CSR_TIMING0_RC_MASK, 23},
    {"RRD_S", 6, LK_CSR_TIMING1, LK_CSR_TIMING1_RRD_S_SHIFT, LK_CSR_TIMING1_RRD_S_MASK, 1},
    {"RRD_L", 6, LK_CSR_TIMING1, LK_CSR_TIMING1_RRD_L_SHIFT, LK_CSR_TIMING1_RRD_L_MASK, 2},
    {"FAW", 6, LK_CSR_TIMING1, LK_CSR_TIMING1_FAW_SHIFT, LK_CSR_TIMING1_FAW_MASK, 8},
    {"CCD_S", 6, LK_CSR_TIMING2, LK_CSR_TIMING2_CCD_S_SHIFT, LK_CSR_TIMING2_CCD_S_MASK, 1},
    {"CCD_L", 6, LK_CSR_TIMING2, LK_CSR_TIMING2_CCD_L_SHIFT, LK_CSR_TIMING2_CCD_L_MASK, 2},
    {"WTR_S", 6, LK_CSR_TIMING2, LK_CSR_TIMING2_WTR_S_SHIFT, LK_CSR_TIMING2_WTR_S_MASK, 2},
    {"WTR_L", 6, LK_CSR_TIMING2, LK_CSR_TIMING2_WTR_L_SHIFT, LK_CSR_TIMING2_WTR_L_MASK, 4},
    {"RTW", 6, LK_CSR_TIMING3, LK_CSR_TIMING3_RTW_SHIFT, LK_CSR_TIMING3_RTW_MASK, 3},
    {"WR", 6, LK_CSR_TIMING3, LK_CSR_TIMING3_WR_SHIFT, LK_CSR_TIMING3_WR_MASK, 8},
    {"RTP", 6, LK_CSR_TIMING3, LK_CSR_TIMING3_RTP_SHIFT, LK_CSR_TIMING3_RTP_MASK, 3},
    {"REFI", 12, LK_CSR_TIMING4, LK_CSR_TIMING4_REFI_SHIFT, LK_CSR_TIMING4_REFI_MASK, 1872},
    {"RFCAB", 9, LK_CSR_TIMING4, LK_CSR_TIMING4_RFCAB_SHIFT, LK_CSR_TIMING4_RFCAB_MASK, 168},
    {"RFCPB", 9, LK_CSR_TIMING5, LK_CSR_TIMING5_RFCPB_SHIFT, LK_CSR_TIMING5_RFCPB_MASK, 96},
    {"RREFD", 6, LK_CSR_TIMING3, LK_CSR_TIMING3_RREFD_SHIFT, LK_CSR_TIMING3_RREFD_MASK, 4},
    {"XP", 6, LK_CSR_TIMING6, LK_CSR_TIMING6_XP_SHIFT, LK_CSR_TIMING6_XP_MASK, 4},
    {"XS", 9, LK_CSR_TIMING5, LK_CSR_TIMING5_XS_SHIFT, LK_CSR_TIMING5_XS_MASK, 173},
    {"RL", 6, LK_CSR_TIMING6, LK_CSR_TIMING6_RL_SHIFT, LK_CSR_TIMING6_RL_MASK, 10},
    {"WL", 6, LK_CSR_TIMING6, LK_CSR_TIMING6_WL_SHIFT, LK_CSR_TIMING6_WL_MASK, 4},
};

const std::vector<uint32_t> kTimingRegs = {LK_CSR_TIMING0, LK_CSR_TIMING1, LK_CSR_TIMING2,
                                           LK_CSR_TIMING3, LK_CSR_TIMING4, LK_CSR_TIMING5,
                                           LK_CSR_TIMING6};

// Read-write registers of the controller window, from the header
struct RwReg {
  const char* name;
  uint32_t addr;
  uint32_t reset;
  uint32_t mask;
};

uint32_t timing_mask(uint32_t reg) {
  uint32_t m = 0;
  for (const auto& f : kTimingFields) {
    if (f.reg == reg) m |= f.mask;
  }
  return m;
}

std::vector<RwReg> rw_registers() {
  return {
      {"INIT_CTRL", LK_CSR_INIT_CTRL, LK_CSR_INIT_CTRL_RESET, LK_CSR_INIT_CTRL_START_MASK},
      {"MAP_CFG", LK_CSR_MAP_CFG, LK_CSR_MAP_CFG_RESET,
       LK_CSR_MAP_CFG_GRANULE_MASK | LK_CSR_MAP_CFG_ORDER_MASK | LK_CSR_MAP_CFG_XOR_EN_MASK |
           LK_CSR_MAP_CFG_CARVE_K_MASK},
      {"TIMING0", LK_CSR_TIMING0, LK_CSR_TIMING0_RESET, timing_mask(LK_CSR_TIMING0)},
      {"TIMING1", LK_CSR_TIMING1, LK_CSR_TIMING1_RESET, timing_mask(LK_CSR_TIMING1)},
      {"TIMING2", LK_CSR_TIMING2, LK_CSR_TIMING2_RESET, timing_mask(LK_CSR_TIMING2)},
      {"TIMING3", LK_CSR_TIMING3, LK_CSR_TIMING3_RESET, timing_mask(LK_CSR_TIMING3)},
      {"TIMING4", LK_CSR_TIMING4, LK_CSR_TIMING4_RESET, timing_mask(LK_CSR_TIMING4)},
      {"TIMING5", LK_CSR_TIMING5, LK_CSR_TIMING5_RESET, timing_mask(LK_CSR_TIMING5)},
      {"TIMING6", LK_CSR_TIMING6, LK_CSR_TIMING6_RESET, timing_mask(LK_CSR_TIMING6)},
      {"SCHED_CFG", LK_CSR_SCHED_CFG, LK_CSR_SCHED_CFG_RESET,
       LK_CSR_SCHED_CFG_AGE_CAP_MASK | LK_CSR_SCHED_CFG_WR_HIGH_MASK |
           LK_CSR_SCHED_CFG_WR_LOW_MASK},
      {"REFRESH_CFG", LK_CSR_REFRESH_CFG, LK_CSR_REFRESH_CFG_RESET,
       LK_CSR_REFRESH_CFG_ENABLE_MASK | LK_CSR_REFRESH_CFG_ALL_BANK_MASK},
      {"POWER_CFG", LK_CSR_POWER_CFG, LK_CSR_POWER_CFG_RESET,
       LK_CSR_POWER_CFG_PD_EN_MASK | LK_CSR_POWER_CFG_SR_EN_MASK},
      {"PD_IDLE", LK_CSR_PD_IDLE, LK_CSR_PD_IDLE_RESET, LK_CSR_PD_IDLE_CYCLES_MASK},
      {"SR_IDLE", LK_CSR_SR_IDLE, LK_CSR_SR_IDLE_RESET, LK_CSR_SR_IDLE_CYCLES_MASK},
      {"ECC_CFG", LK_CSR_ECC_CFG, LK_CSR_ECC_CFG_RESET, LK_CSR_ECC_CFG_E_MASK},
      {"MAINT_CFG", LK_CSR_MAINT_CFG, LK_CSR_MAINT_CFG_RESET, LK_CSR_MAINT_CFG_AGE_CAP_MASK},
      {"CCOL_IDLE", LK_CSR_CCOL_IDLE, LK_CSR_CCOL_IDLE_RESET, LK_CSR_CCOL_IDLE_CYCLES_MASK},
      {"IRQ_ENABLE", LK_CSR_IRQ_ENABLE, LK_CSR_IRQ_ENABLE_RESET, 0xFu},
  };
}

// Write rules of the register chapter, applied to a full set of register values
bool registers_legal(const std::map<uint32_t, uint32_t>& regs) {
  for (const auto& f : kTimingFields) {
    const uint32_t v = field(regs.at(f.reg), f.mask, f.shift);
    if (v == 0) return false;
    if (std::string(f.name) == "CCD_L" && v < 2) return false;
  }
  const uint32_t map = regs.at(LK_CSR_MAP_CFG);
  if (field(map, LK_CSR_MAP_CFG_GRANULE_MASK, LK_CSR_MAP_CFG_GRANULE_SHIFT) > LK_MAP_GRANULE_MAX) {
    return false;
  }
  if (field(map, LK_CSR_MAP_CFG_CARVE_K_MASK, LK_CSR_MAP_CFG_CARVE_K_SHIFT) > LK_MAP_CARVE_K_MAX) {
    return false;
  }
  const uint32_t sched = regs.at(LK_CSR_SCHED_CFG);
  const uint32_t age = field(sched, LK_CSR_SCHED_CFG_AGE_CAP_MASK, LK_CSR_SCHED_CFG_AGE_CAP_SHIFT);
  const uint32_t high = field(sched, LK_CSR_SCHED_CFG_WR_HIGH_MASK, LK_CSR_SCHED_CFG_WR_HIGH_SHIFT);
  const uint32_t low = field(sched, LK_CSR_SCHED_CFG_WR_LOW_MASK, LK_CSR_SCHED_CFG_WR_LOW_SHIFT);
  if (age == 0 || high > LK_SCHED_WR_HIGH_MAX || low >= high) return false;
  if (field(regs.at(LK_CSR_MAINT_CFG), LK_CSR_MAINT_CFG_AGE_CAP_MASK, LK_CSR_MAINT_CFG_AGE_CAP_SHIFT) == 0) {
    return false;
  }
  if (field(regs.at(LK_CSR_ECC_CFG), LK_CSR_ECC_CFG_E_MASK, LK_CSR_ECC_CFG_E_SHIFT) > LK_ECC_E_MAX) {
    return false;
  }
  return true;
}

uint32_t strobe_mask(uint8_t strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; b++) {
    if ((strb >> b) & 1u) m |= 0xFFu << (8 * b);
  }
  return m;
}

// Error log model: a one-entry stage per PC, round robin into a 16-deep log
struct LogEntry {
  uint32_t line;
  uint32_t pc;
  uint32_t word;
  uint32_t type;
  uint32_t syndrome;
  uint32_t profile;
  uint32_t req;
};

struct Event {
  uint32_t kind;
  uint32_t req;
  uint32_t line;
  uint32_t word;
  uint32_t profile;
  std::array<uint32_t, kRows / 32> syndrome;
};

struct RasModel {
  std::array<std::optional<LogEntry>, kPcs> stage;
  std::deque<LogEntry> log;
  unsigned last = kPcs - 1;
  uint32_t dropped = 0;
  std::array<uint32_t, kPcs> ce{};
  std::array<uint32_t, kPcs> ue{};
  uint32_t threshold = 0;
  bool ue_seen = false;
  bool threshold_seen = false;
  bool drop_seen = false;

  static uint32_t step_saturating(uint32_t v) { return v == 0xFFFFFFFFu ? v : v + 1; }

  void step(const std::array<std::optional<Event>, kPcs>& events) {
    if (log.size() < kLogDepth) {
      for (unsigned k = 1; k <= kPcs; k++) {
        const unsigned idx = (last + k) % kPcs;
        if (stage[idx]) {
          log.push_back(*stage[idx]);
          stage[idx].reset();
          last = idx;
          break;
        }
      }
    }
    for (unsigned c = 0; c < kPcs; c++) {
      if (!events[c]) continue;
      const Event& e = *events[c];
      if (e.kind == 0) {
        const uint32_t before = ce[c];
        ce[c] = step_saturating(ce[c]);
        if (ce[c] != before && threshold != 0 && ce[c] == threshold) threshold_seen = true;
      } else if (e.kind == 1) {
        ue[c] = step_saturating(ue[c]);
        ue_seen = true;
      }
      if (stage[c]) {
        dropped = dropped == 0xFFFFFFFFu ? dropped : dropped + 1;
        drop_seen = true;
      } else {
        stage[c] = LogEntry{e.line, c, e.word, e.kind, e.syndrome[0] & 0xFFFFu, e.profile, e.req};
      }
    }
  }

  void drain() {
    std::array<std::optional<Event>, kPcs> none{};
    for (unsigned i = 0; i < kPcs; i++) step(none);
  }
};

class Bench {
 public:
  Bench() : context_(std::make_unique<VerilatedContext>()), rng_(kSeed) {
    context_->randReset(2);
    context_->randSeed(static_cast<int>(kSeed & 0x7FFFFFFF));
    context_->assertOn(false);
    top_ = std::make_unique<Vtb_csr_top>(context_.get());
  }

  // Test bookkeeping
  void begin(const std::string& name) {
    test_name_ = name;
    checks_ = 0;
    failures_ = 0;
    std::printf("test %s: running\n", name.c_str());
    std::fflush(stdout);
  }

  void end() {
    if (failures_ == 0) {
      passed_++;
      std::printf("test %s: PASS (%d checks)\n", test_name_.c_str(), checks_);
    } else {
      failed_++;
      std::printf("test %s: FAIL (%d of %d checks failed)\n", test_name_.c_str(), failures_,
                  checks_);
    }
    std::fflush(stdout);
  }

  bool check(bool ok, const char* format, ...) {
    checks_++;
    if (!ok) {
      failures_++;
      if (failures_ <= 8) {
        std::va_list args;
        va_start(args, format);
        std::printf("  FAIL cycle %llu: ", static_cast<unsigned long long>(cycle_));
        std::vprintf(format, args);
        std::printf("\n");
        va_end(args);
      }
      if (stop_on_fail()) {
        std::printf("test %s: FAIL, stopped at the first failure\n", test_name_.c_str());
        std::fflush(stdout);
        std::exit(1);
      }
    }
    return ok;
  }

  bool check_eq(uint64_t got, uint64_t want, const char* what) {
    return check(got == want, "%s: got 0x%llx, want 0x%llx", what,
                 static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
  }

  int summary() const {
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return failed_ == 0 ? 0 : 1;
  }

  // Clock, monitors and the environment of the units
  void tick() {
    top_->clk_i = 0;
    drive_environment();
    top_->eval();
    monitor();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
  }

  void ticks(int n) {
    for (int i = 0; i < n; i++) tick();
  }

  void reset(int cycles, bool hold_access) {
    top_->rst_ni = 0;
    context_->assertOn(true);
    top_->psel_i = hold_access ? 1 : 0;
    top_->penable_i = hold_access ? 1 : 0;
    top_->eval();
    for (int i = 0; i < cycles; i++) {
      top_->clk_i = 0;
      top_->eval();
      check(top_->pready_o == 0, "pready high during reset");
      check(top_->pslverr_o == 0, "pslverr high during reset");
      check(top_->prdata_o == 0, "prdata not zero during reset");
      top_->clk_i = 1;
      top_->eval();
      cycle_++;
    }
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 1;
    top_->eval();
    clear_environment();
    map_last_ = get_bits(top_->map_cfg_o, 0, 16);
  }

  struct ApbResult {
    uint32_t data = 0;
    bool error = false;
    int waits = 0;
    bool timeout = false;
  };

  // One APB transfer, setup then access until PREADY
  ApbResult apb(bool write, uint32_t addr, uint32_t wdata, uint8_t strb, bool setup_done = false) {
    ApbResult r;
    top_->psel_i = 1;
    top_->pwrite_i = write;
    top_->paddr_i = addr;
    top_->pwdata_i = write ? wdata : 0;
    top_->pstrb_i = write ? strb : 0;
    if (!setup_done) {
      top_->penable_i = 0;
      tick();
    }
    top_->penable_i = 1;
    for (;;) {
      top_->clk_i = 0;
      top_->eval();
      if (top_->pready_o) {
        r.data = top_->prdata_o;
        r.error = top_->pslverr_o;
        tick();
        break;
      }
      tick();
      r.waits++;
      if (r.waits > kMaxWaits) {
        r.timeout = true;
        check(false, "no PREADY for 0x%04x", addr);
        break;
      }
    }
    top_->psel_i = 0;
    top_->penable_i = 0;
    return r;
  }

  uint32_t read(uint32_t addr, bool expect_error = false) {
    ApbResult r = apb(false, addr, 0, 0);
    check(r.error == expect_error, "read 0x%04x: pslverr %d, want %d", addr, r.error, expect_error);
    check(r.waits == expected_waits(addr) || expect_error, "read 0x%04x: %d wait states, want %d",
          addr, r.waits, expected_waits(addr));
    return r.data;
  }

  void write(uint32_t addr, uint32_t data, bool expect_error = false, uint8_t strb = 0xF) {
    ApbResult r = apb(true, addr, data, strb);
    check(r.error == expect_error, "write 0x%04x = 0x%08x strb %x: pslverr %d, want %d", addr,
          data, strb, r.error, expect_error);
    check(r.waits == expected_waits(addr) || expect_error, "write 0x%04x: %d wait states, want %d",
          addr, r.waits, expected_waits(addr));
  }

  static int expected_waits(uint32_t addr) { return addr >= LK_RAS_BASE ? 1 : 0; }

  Vtb_csr_top& top() { return *top_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }

  uint32_t random(uint32_t bound) {
    return static_cast<uint32_t>(std::uniform_int_distribution<uint64_t>(0, bound - 1)(rng_));
  }

  // Environment controls
  bool events_on = false;
  double event_rate = 0.3;
  bool scrub_env_on = false;
  double ready_rate = 0.7;
  bool defect_driver_on = false;
  RasModel ras;

  // Scrub bookkeeping per PC
  struct ScrubTrack {
    uint32_t next_line = 0;
    uint64_t last_accept = 0;
    bool have_accept = false;
    bool outstanding = false;
    uint32_t tag = 0;
    uint64_t response_at = 0;
    uint32_t responses = 0;
    uint32_t accepts = 0;
  };
  std::array<ScrubTrack, kPcs> scrub{};
  uint32_t scrub_interval = 0;
  uint32_t defect_accepts = 0;
  uint32_t defect_priority_checks = 0;

 private:
  void clear_environment() {
    top_->ev_valid_i = 0;
    top_->maint_ready_i = 0;
    top_->maint_rsp_valid_i = 0;
    top_->tb_defect_valid_i = 0;
    top_->timing_apply_ack_i = 0;
    top_->slot_exhausted_i = 0;
    prev_valid_ = {};
    prev_ready_ = {};
    prev_payload_ = {};
    prev_scrub_held_ = {};
    for (auto& s : scrub) s = ScrubTrack{};
    defect_pending_ = false;
    defect_taken_ = false;
  }

  void drive_environment() {
    std::array<std::optional<Event>, kPcs> events{};
    top_->ev_valid_i = 0;
    if (events_on) {
      for (unsigned c = 0; c < kPcs; c++) {
        if (std::bernoulli_distribution(event_rate)(rng_)) {
          Event e;
          const uint32_t pick = random(8);
          e.kind = pick < 5 ? 0 : (pick < 7 ? 1 : 2);
          e.req = random(12);
          e.line = random(1u << kLineBits);
          e.word = random(2);
          e.profile = random(8);
          for (auto& w : e.syndrome) w = static_cast<uint32_t>(rng_());
          events[c] = e;
          set_bits(top_->ev_valid_i, c, 1, 1);
          set_bits(top_->ev_kind_i, 2 * c, 2, e.kind);
          set_bits(top_->ev_req_i, 4 * c, 4, e.req);
          set_bits(top_->ev_addr_i, kLineBits * c, kLineBits, e.line);
          set_bits(top_->ev_word_i, c, 1, e.word);
          set_bits(top_->ev_profile_i, 3 * c, 3, e.profile);
          for (unsigned w = 0; w < kRows / 32; w++) {
            set_bits(top_->ev_syndrome_i, kRows * c + 32 * w, 32, e.syndrome[w]);
          }
        }
      }
    }
    ras.step(events);

    // Maintenance ready and scrub responses
    top_->maint_rsp_valid_i = 0;
    if (scrub_env_on) {
      for (unsigned c = 0; c < kPcs; c++) {
        set_bits(top_->maint_ready_i, c, 1, std::bernoulli_distribution(ready_rate)(rng_));
        ScrubTrack& s = scrub[c];
        if (s.outstanding && cycle_ >= s.response_at) {
          set_bits(top_->maint_rsp_valid_i, c, 1, 1);
          set_bits(top_->maint_rsp_kind_i, 4 * c, 4, kReqScrub);
          set_bits(top_->maint_rsp_tag_i, kTagBits * c, kTagBits, s.tag);
          s.outstanding = false;
          s.responses++;
        } else if (random(16) == 0) {
          // A response of another kind, or a scrub response with another tag, must not count
          const bool other_kind = random(2) == 0;
          set_bits(top_->maint_rsp_valid_i, c, 1, 1);
          set_bits(top_->maint_rsp_kind_i, 4 * c, 4, other_kind ? kReqMaintRead : kReqScrub);
          set_bits(top_->maint_rsp_tag_i, kTagBits * c, kTagBits, other_kind ? s.tag : s.tag ^ 1u);
        }
      }
    } else {
      top_->maint_ready_i = 0;
    }

    // Stand-in for the defect unit's maintenance requests; a taken request drops in the next cycle
    if (defect_taken_) {
      top_->tb_defect_valid_i = 0;
      defect_taken_ = false;
    }
    if (defect_driver_on && !defect_pending_ && random(4) == 0) {
      defect_pending_ = true;
      top_->tb_defect_valid_i = 1;
      top_->tb_defect_pc_i = random(kPcs);
      top_->tb_defect_addr_i = random(1u << kLineBits);
      top_->tb_defect_tag_i = random(1u << kTagBits);
      top_->tb_defect_wdata_i = rng_();
    }
    if (!defect_driver_on && !defect_pending_) top_->tb_defect_valid_i = 0;
  }

  void monitor() {
    check(top_->idle_outputs_o == 1, "a migration, persistent-error or maintenance output is not idle");

    // The map changes only after a cycle with the hold up and everything idle
    const uint64_t map_now = get_bits(top_->map_cfg_o, 0, 16);
    if (map_now != map_last_) {
      check(prev_all_idle_ && prev_hold_, "map_cfg_o changed without hold and idle");
    }
    map_last_ = map_now;
    prev_all_idle_ = (get_bits(top_->port_idle_i, 0, kPorts) == (1ull << kPorts) - 1) &&
                     (get_bits(top_->pc_idle_i, 0, kPcs) == (1ull << kPcs) - 1);
    prev_hold_ = top_->map_hold_o;

    if (!scrub_env_on && !defect_driver_on && !defect_pending_) return;

    const bool defect_valid = top_->tb_defect_valid_i;
    const unsigned defect_pc = top_->tb_defect_pc_i;
    for (unsigned c = 0; c < kPcs; c++) {
      const bool valid = get_bits(top_->maint_valid_o, c, 1);
      const bool ready = get_bits(top_->maint_ready_i, c, 1);
      const uint64_t kind = get_bits(top_->maint_kind_o, 4 * c, 4);
      const uint64_t line = get_bits(top_->maint_addr_o, kLineBits * c, kLineBits);
      const uint64_t tag = get_bits(top_->maint_tag_o, kTagBits * c, kTagBits);
      const uint64_t buffer = get_bits(top_->maint_buf_o, kMergeBits * c, kMergeBits);
      const uint64_t payload = (kind << 40) | (line << 12) | (tag << 6) | buffer;

      // A request stays until the PC takes it
      if (prev_valid_[c] && !prev_ready_[c]) {
        check(valid && payload == prev_payload_[c], "PC %u request changed before it was taken",
              c);
      }

      const bool defect_here = defect_valid && defect_pc == c;
      const bool defect_wins = defect_here && !prev_scrub_held_[c];
      if (defect_wins) {
        defect_priority_checks++;
        check(valid && kind == kReqMaintRead && line == top_->tb_defect_addr_i &&
                  tag == top_->tb_defect_tag_i && buffer == kDefectBuffer &&
                  get_bits(top_->maint_wdata_low_o, 64 * c, 64) == top_->tb_defect_wdata_i,
              "PC %u does not carry the defect request", c);
      }

      bool scrub_accepted = false;
      if (valid && ready) {
        if (kind == kReqScrub) {
          scrub_accepted = true;
          ScrubTrack& s = scrub[c];
          check(!defect_wins, "PC %u took a scrub over a defect request", c);
          check(!s.outstanding, "PC %u scrub issued while one is in flight", c);
          check(line == s.next_line, "PC %u scrub line 0x%llx, want 0x%x", c,
                static_cast<unsigned long long>(line), s.next_line);
          check(buffer == kScrubBuffer, "PC %u scrub buffer %llu", c,
                static_cast<unsigned long long>(buffer));
          check((tag >> 3) == kScrubSlot, "PC %u scrub tag 0x%llx", c,
                static_cast<unsigned long long>(tag));
          if (s.have_accept && scrub_interval != 0) {
            check(cycle_ - s.last_accept >= scrub_interval, "PC %u scrubs %llu cycles apart", c,
                  static_cast<unsigned long long>(cycle_ - s.last_accept));
          }
          s.next_line = (s.next_line + 1) & ((1u << kLineBits) - 1);
          s.last_accept = cycle_;
          s.have_accept = true;
          s.outstanding = true;
          s.tag = static_cast<uint32_t>(tag);
          s.response_at = cycle_ + 3 + random(30);
          s.accepts++;
        }
      }

      const bool defect_ready_expected = defect_wins && ready;
      if (defect_here) {
        check(top_->tb_defect_ready_o == defect_ready_expected, "defect ready %d, want %d",
              top_->tb_defect_ready_o, defect_ready_expected);
        if (defect_ready_expected) {
          defect_accepts++;
          defect_pending_ = false;
          defect_taken_ = true;
        }
      }

      prev_scrub_held_[c] = valid && !ready && !defect_wins && kind == kReqScrub;
      prev_valid_[c] = valid;
      prev_ready_[c] = ready;
      prev_payload_[c] = payload;
      (void)scrub_accepted;
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_csr_top> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  std::string test_name_;
  int checks_ = 0;
  int failures_ = 0;
  int passed_ = 0;
  int failed_ = 0;
  uint64_t map_last_ = 0;
  bool prev_all_idle_ = false;
  bool prev_hold_ = false;
  std::array<bool, kPcs> prev_valid_{};
  std::array<bool, kPcs> prev_ready_{};
  std::array<uint64_t, kPcs> prev_payload_{};
  std::array<bool, kPcs> prev_scrub_held_{};
  bool defect_pending_ = false;
  bool defect_taken_ = false;
};

// Output structs, in lk_pkg declaration order from the top bit down
struct Fields {
  std::map<std::string, uint64_t> value;
};

template <class T>
Fields unpack(const T& port, const std::vector<std::pair<const char*, unsigned>>& layout) {
  unsigned total = 0;
  for (const auto& f : layout) total += f.second;
  Fields r;
  unsigned msb = total;
  for (const auto& f : layout) {
    msb -= f.second;
    r.value[f.first] = get_bits(port, msb, f.second);
  }
  return r;
}

Fields timing_port(Vtb_csr_top& top) {
  std::vector<std::pair<const char*, unsigned>> layout;
  for (const auto& f : kTimingFields) layout.push_back({f.name, f.width});
  return unpack(top.timing_shadow_o, layout);
}

Fields map_port(Vtb_csr_top& top) {
  return unpack(top.map_cfg_o, {{"granule", 3}, {"order", 1}, {"xor_en", 1}, {"carve_k", 11}});
}

Fields sched_port(Vtb_csr_top& top) {
  return unpack(top.sched_cfg_o, {{"age_cap", 10}, {"maint_age_cap", 10}, {"wr_high", 6}, {"wr_low", 6}});
}

Fields refresh_port(Vtb_csr_top& top) {
  return unpack(top.refresh_cfg_o, {{"enable", 1}, {"mode", 1}});
}

Fields power_port(Vtb_csr_top& top) {
  return unpack(top.power_cfg_o,
                {{"pd_enable", 1}, {"sr_enable", 1}, {"pd_idle", 16}, {"sr_idle", 20}, {"ccol_idle", 16}});
}

// Compare every configuration output with a set of register values
void check_outputs(Bench& b, const std::map<uint32_t, uint32_t>& regs, bool map_applied) {
  Vtb_csr_top& top = b.top();
  top.eval();
  const Fields timing = timing_port(top);
  for (const auto& f : kTimingFields) {
    b.check_eq(timing.value.at(f.name), field(regs.at(f.reg), f.mask, f.shift), f.name);
  }
  if (map_applied) {
    const Fields map = map_port(top);
    const uint32_t m = regs.at(LK_CSR_MAP_CFG);
    b.check_eq(map.value.at("granule"),
               field(m, LK_CSR_MAP_CFG_GRANULE_MASK, LK_CSR_MAP_CFG_GRANULE_SHIFT), "map granule");
    b.check_eq(map.value.at("order"),
               field(m, LK_CSR_MAP_CFG_ORDER_MASK, LK_CSR_MAP_CFG_ORDER_SHIFT), "map order");
    b.check_eq(map.value.at("xor_en"),
               field(m, LK_CSR_MAP_CFG_XOR_EN_MASK, LK_CSR_MAP_CFG_XOR_EN_SHIFT), "map xor_en");
    b.check_eq(map.value.at("carve_k"),
               field(m, LK_CSR_MAP_CFG_CARVE_K_MASK, LK_CSR_MAP_CFG_CARVE_K_SHIFT), "map carve_k");
  }
  const Fields sched = sched_port(top);
  const uint32_t s = regs.at(LK_CSR_SCHED_CFG);
  b.check_eq(sched.value.at("age_cap"),
             field(s, LK_CSR_SCHED_CFG_AGE_CAP_MASK, LK_CSR_SCHED_CFG_AGE_CAP_SHIFT), "age_cap");
  b.check_eq(sched.value.at("maint_age_cap"),
             field(regs.at(LK_CSR_MAINT_CFG), LK_CSR_MAINT_CFG_AGE_CAP_MASK, LK_CSR_MAINT_CFG_AGE_CAP_SHIFT),
             "maint_age_cap");
  b.check_eq(sched.value.at("wr_high"),
             field(s, LK_CSR_SCHED_CFG_WR_HIGH_MASK, LK_CSR_SCHED_CFG_WR_HIGH_SHIFT), "wr_high");
  b.check_eq(sched.value.at("wr_low"),
             field(s, LK_CSR_SCHED_CFG_WR_LOW_MASK, LK_CSR_SCHED_CFG_WR_LOW_SHIFT), "wr_low");
  const Fields refresh = refresh_port(top);
  const uint32_t r = regs.at(LK_CSR_REFRESH_CFG);
  b.check_eq(refresh.value.at("enable"),
             field(r, LK_CSR_REFRESH_CFG_ENABLE_MASK, LK_CSR_REFRESH_CFG_ENABLE_SHIFT),
             "refresh enable");
  b.check_eq(refresh.value.at("mode"),
             field(r, LK_CSR_REFRESH_CFG_ALL_BANK_MASK, LK_CSR_REFRESH_CFG_ALL_BANK_SHIFT),
             "refresh mode");
  const Fields power = power_port(top);
  const uint32_t p = regs.at(LK_CSR_POWER_CFG);
  b.check_eq(power.value.at("pd_enable"),
             field(p, LK_CSR_POWER_CFG_PD_EN_MASK, LK_CSR_POWER_CFG_PD_EN_SHIFT), "pd_enable");
  b.check_eq(power.value.at("sr_enable"),
             field(p, LK_CSR_POWER_CFG_SR_EN_MASK, LK_CSR_POWER_CFG_SR_EN_SHIFT), "sr_enable");
  b.check_eq(power.value.at("pd_idle"), regs.at(LK_CSR_PD_IDLE), "pd_idle");
  b.check_eq(power.value.at("sr_idle"), regs.at(LK_CSR_SR_IDLE), "sr_idle");
  b.check_eq(power.value.at("ccol_idle"), regs.at(LK_CSR_CCOL_IDLE), "ccol_idle");
  b.check_eq(top.ecc_e_o, field(regs.at(LK_CSR_ECC_CFG), LK_CSR_ECC_CFG_E_MASK, 0), "ecc_e");
  b.check_eq(top.init_start_o, regs.at(LK_CSR_INIT_CTRL) & 1u, "init_start");
}

std::map<uint32_t, uint32_t> reset_registers() {
  std::map<uint32_t, uint32_t> regs;
  for (const auto& r : rw_registers()) regs[r.addr] = r.reset;
  return regs;
}

void set_idle(Bench& b, bool idle) {
  b.top().port_idle_i = idle ? static_cast<uint32_t>((1u << kPorts) - 1) : 0;
  b.top().pc_idle_i = idle ? static_cast<uint32_t>((1u << kPcs) - 1) : 0;
}

void wait_table_clear(Bench& b) {
  for (int i = 0; i < 2 * kTableClearCycles; i += 64) {
    if (b.read(LK_DEFECT_ASSIGN_STATUS) == 0) return;
    b.ticks(64);
  }
  b.check(false, "region table clear did not finish");
}

// Tests
void test_header_defaults(Bench& b) {
  b.begin("header_defaults");
  std::map<uint32_t, uint32_t> packed;
  for (const auto& f : kTimingFields) packed[f.reg] |= (f.default_value << f.shift) & f.mask;
  for (const auto& f : kTimingFields) {
    b.check_eq(field(packed[f.reg], f.mask, f.shift), f.default_value, f.name);
  }
  b.check_eq(packed[LK_CSR_TIMING0], LK_CSR_TIMING0_RESET, "TIMING0 reset");
  b.check_eq(packed[LK_CSR_TIMING1], LK_CSR_TIMING1_RESET, "TIMING1 reset");
  b.check_eq(packed[LK_CSR_TIMING2], LK_CSR_TIMING2_RESET, "TIMING2 reset");
  b.check_eq(packed[LK_CSR_TIMING3], LK_CSR_TIMING3_RESET, "TIMING3 reset");
  b.check_eq(packed[LK_CSR_TIMING4], LK_CSR_TIMING4_RESET, "TIMING4 reset");
  b.check_eq(packed[LK_CSR_TIMING5], LK_CSR_TIMING5_RESET, "TIMING5 reset");
  b.check_eq(packed[LK_CSR_TIMING6], LK_CSR_TIMING6_RESET, "TIMING6 reset");
  b.check(registers_legal(reset_registers()), "reset values break the write rules");
  b.end();
}

void test_reset_values(Bench& b) {
  b.begin("reset_values");
  set_idle(b, true);
  b.top().init_done_i = 0;
  b.reset(5, false);

  // The region table clear is still running in the first cycles
  b.check_eq(b.read(LK_DEFECT_ASSIGN_STATUS), 1, "ASSIGN_STATUS just after reset");

  b.check_eq(b.read(LK_CSR_ID), LK_CSR_ID_RESET, "ID");
  const uint32_t build = b.read(LK_CSR_BUILD);
  b.check_eq(field(build, LK_CSR_BUILD_NUM_PORTS_MASK, LK_CSR_BUILD_NUM_PORTS_SHIFT), kPorts,
             "BUILD.NUM_PORTS");
  b.check_eq(field(build, LK_CSR_BUILD_NUM_PCS_MASK, LK_CSR_BUILD_NUM_PCS_SHIFT), kPcs,
             "BUILD.NUM_PCS");
  for (const auto& r : rw_registers()) b.check_eq(b.read(r.addr), r.reset, r.name);
  b.check_eq(b.read(LK_CSR_MAP_STATUS), LK_CSR_MAP_STATUS_RESET, "MAP_STATUS");
  b.check_eq(b.read(LK_CSR_TIMING_APPLY), LK_CSR_TIMING_APPLY_RESET, "TIMING_APPLY");
  b.check_eq(b.read(LK_CSR_TIMING_STATUS), LK_CSR_TIMING_STATUS_RESET, "TIMING_STATUS");
  b.check_eq(b.read(LK_CSR_IRQ_RAW), LK_CSR_IRQ_RAW_RESET, "IRQ_RAW");
  b.check_eq(b.read(LK_CSR_IRQ_STATUS), LK_CSR_IRQ_STATUS_RESET, "IRQ_STATUS");
  b.check_eq(b.read(LK_CSR_INIT_STATUS), LK_CSR_INIT_STATUS_RESET, "INIT_STATUS");
  b.check_eq(b.read(LK_CSR_POWER_STATUS), LK_CSR_POWER_STATUS_RESET, "POWER_STATUS");
  for (uint32_t p = 0; p < LK_PROFILES; p++) {
    for (uint32_t w = 0; w < LK_PROFILE_WORDS; w++) {
      b.check_eq(b.read(LK_CSR_PROFILE_MASK(p, w)), LK_PROFILE_MASK_RESET(p, w), "CSR profile");
      b.check_eq(b.read(LK_DEFECT_PROFILE_MASK(p, w)), LK_PROFILE_MASK_RESET(p, w),
                 "defect profile");
      b.check_eq(get_bits(b.top().profile_mask_o, kRows * p + 32 * w, 32),
                 LK_PROFILE_MASK_RESET(p, w), "profile_mask_o");
    }
  }

  // RAS window
  b.check_eq(b.read(LK_RAS_IRQ_RAW), LK_RAS_IRQ_RAW_RESET, "RAS_IRQ_RAW");
  b.check_eq(b.read(LK_RAS_IRQ_STATUS), LK_RAS_IRQ_STATUS_RESET, "RAS_IRQ_STATUS");
  b.check_eq(b.read(LK_RAS_IRQ_ENABLE), LK_RAS_IRQ_ENABLE_RESET, "RAS_IRQ_ENABLE");
  b.check_eq(b.read(LK_RAS_CE_THRESHOLD), LK_RAS_CE_THRESHOLD_RESET, "CE_THRESHOLD");
  b.check_eq(b.read(LK_RAS_SCRUB_INTERVAL), LK_RAS_SCRUB_INTERVAL_RESET, "SCRUB_INTERVAL");
  for (uint32_t c = 0; c < kPcs; c++) {
    b.check_eq(b.read(LK_RAS_CE_COUNT(c)), LK_RAS_CE_COUNT_RESET, "CE_COUNT");
    b.check_eq(b.read(LK_RAS_UE_COUNT(c)), LK_RAS_UE_COUNT_RESET, "UE_COUNT");
    b.check_eq(b.read(LK_RAS_SCRUB_ADDR(c)), LK_RAS_SCRUB_ADDR_RESET, "SCRUB_ADDR");
    b.check_eq(b.read(LK_RAS_SCRUB_COUNT(c)), LK_RAS_SCRUB_COUNT_RESET, "SCRUB_COUNT");
  }
  b.check_eq(b.read(LK_RAS_LOG_STATUS), LK_RAS_LOG_STATUS_RESET, "LOG_STATUS");
  b.check_eq(b.read(LK_RAS_LOG_DROPPED), LK_RAS_LOG_DROPPED_RESET, "LOG_DROPPED");
  b.check_eq(b.read(LK_RAS_LOG_HEAD0), LK_RAS_LOG_HEAD0_RESET, "LOG_HEAD0 empty");
  b.check_eq(b.read(LK_RAS_LOG_HEAD1), LK_RAS_LOG_HEAD1_RESET, "LOG_HEAD1 empty");
  b.check_eq(b.read(LK_RAS_LOG_POP), LK_RAS_LOG_POP_RESET, "LOG_POP reads zero");

  // Defect window
  for (uint32_t p = 0; p < LK_PROFILES; p++) {
    b.check_eq(b.read(LK_DEFECT_PROFILE_REFCOUNT(p)), p == 0 ? LK_REGIONS_PER_PC * kPcs : 0,
               "PROFILE_REFCOUNT");
  }
  b.check_eq(b.read(LK_DEFECT_PROFILE_BUSY), LK_DEFECT_PROFILE_BUSY_RESET, "PROFILE_BUSY");
  b.check_eq(get_bits(b.top().profile_busy_o, 0, 8), LK_DEFECT_PROFILE_BUSY_RESET,
             "profile_busy_o");
  b.check_eq(b.read(LK_DEFECT_ASSIGN_SLOT), LK_DEFECT_ASSIGN_SLOT_RESET, "ASSIGN_SLOT");
  b.check_eq(b.read(LK_DEFECT_ASSIGN), LK_DEFECT_ASSIGN_RESET, "ASSIGN");
  wait_table_clear(b);

  // Outputs
  check_outputs(b, reset_registers(), true);
  b.check_eq(b.top().map_hold_o, 0, "map_hold_o");
  b.check_eq(b.top().timing_apply_req_o, 0, "timing_apply_req_o");
  b.check_eq(b.top().irq_o, 0, "irq_o");
  b.check_eq(b.top().region_wr_valid_o, 0, "region_wr_valid_o");
  b.check_eq(b.top().maint_valid_o, 0, "maint_valid_o");
  b.end();
}

void test_status_inputs(Bench& b) {
  b.begin("status_inputs");
  for (int i = 0; i < 40; i++) {
    const uint32_t done = b.random(1u << kPcs);
    const uint32_t pc_idle = b.random(1u << kPcs);
    const uint32_t port_idle = b.random(1u << kPorts);
    const uint32_t temp = b.random(4);
    uint32_t power = 0;
    for (unsigned c = 0; c < kPcs; c++) power |= b.random(4) << (2 * c);
    b.top().init_done_i = done;
    b.top().pc_idle_i = pc_idle;
    b.top().port_idle_i = port_idle;
    b.top().temp_i = temp;
    set_bits(b.top().power_state_i, 0, 2 * kPcs, power);
    b.check_eq(b.read(LK_CSR_INIT_STATUS), done, "INIT_STATUS");
    const uint32_t idle = b.read(LK_CSR_IDLE_STATUS);
    b.check_eq(field(idle, LK_CSR_IDLE_STATUS_PC_MASK, LK_CSR_IDLE_STATUS_PC_SHIFT), pc_idle,
               "IDLE_STATUS.PC");
    b.check_eq(field(idle, LK_CSR_IDLE_STATUS_PORT_MASK, LK_CSR_IDLE_STATUS_PORT_SHIFT), port_idle,
               "IDLE_STATUS.PORT");
    const uint32_t state = b.read(LK_CSR_POWER_STATUS);
    for (unsigned c = 0; c < kPcs; c++) {
      b.check_eq(field(state, LK_CSR_POWER_STATUS_PC_MASK(c), LK_CSR_POWER_STATUS_PC_SHIFT(c)),
                 (power >> (2 * c)) & 3u, "POWER_STATUS");
    }
    b.check_eq(state >> (2 * kPcs), 0, "POWER_STATUS unused PCs");
    b.check_eq(b.read(LK_CSR_TEMP), temp, "TEMP");
  }
  b.top().init_done_i = 0;
  set_idle(b, true);
  b.end();
}

void test_read_write(Bench& b) {
  b.begin("read_write");
  set_idle(b, true);
  std::map<uint32_t, uint32_t> regs;
  for (const auto& r : rw_registers()) regs[r.addr] = b.read(r.addr);
  const auto list = rw_registers();
  int accepted = 0;
  int refused = 0;
  for (int i = 0; i < 600; i++) {
    const RwReg& r = list[b.random(static_cast<uint32_t>(list.size()))];
    uint32_t value = static_cast<uint32_t>(b.rng()());
    // Bias toward legal values so that both outcomes are common
    if (b.random(2) == 0) value &= 0x0F0F0F0Fu | 0x00000101u;
    const uint8_t strb = b.random(3) == 0 ? static_cast<uint8_t>(b.random(16)) : 0xF;
    const uint32_t merged =
        ((regs[r.addr] & ~strobe_mask(strb)) | (value & strobe_mask(strb))) & r.mask;
    auto candidate = regs;
    candidate[r.addr] = merged;
    const bool legal = registers_legal(candidate);
    b.write(r.addr, value, !legal, strb);
    if (legal) {
      regs[r.addr] = merged;
      accepted++;
    } else {
      refused++;
    }
    b.check_eq(b.read(r.addr), regs[r.addr], r.name);
    check_outputs(b, regs, true);
  }
  b.check(accepted > 100 && refused > 50, "too few cases: %d accepted, %d refused", accepted,
          refused);
  std::printf("  %d writes accepted, %d refused by the write rules\n", accepted, refused);

  // Restore the reset values
  for (const auto& r : rw_registers()) b.write(r.addr, r.reset);
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  check_outputs(b, reset_registers(), true);
  b.end();
}

void test_slverr(Bench& b) {
  b.begin("slverr");
  set_idle(b, true);

  // Unmapped and unaligned
  const std::vector<uint32_t> unmapped = {0x0008, 0x000C, 0x0024, 0x003C, 0x005C, 0x0068, 0x00B0,
                                          0x00AC, 0x00FC, 0x0180, 0x0FFC, 0x100C, 0x1014, 0x10C0,
                                          0x1114, 0x1FFC, 0x2100, 0x20A4, 0x20BC, 0x2FFC, 0x3000,
                                          0x8000, 0xFFFC};
  for (uint32_t a : unmapped) {
    b.read(a, true);
    b.write(a, 0xFFFFFFFFu, true);
  }
  for (uint32_t a : {0x0001u, 0x0002u, 0x0013u, 0x1002u, 0x2001u}) {
    b.read(a, true);
    b.write(a, 0, true);
  }
  for (uint32_t c = kPcs; c < 8; c++) {
    b.read(LK_RAS_CE_COUNT(c), true);
    b.read(LK_RAS_SCRUB_COUNT(c), true);
    b.write(LK_RAS_UE_COUNT(c), 0, true);
  }

  // Read-only registers
  const std::vector<uint32_t> read_only = {
      LK_CSR_ID,          LK_CSR_BUILD,          LK_CSR_INIT_STATUS,          LK_CSR_IDLE_STATUS,
      LK_CSR_POWER_STATUS, LK_CSR_TEMP,          LK_CSR_MAP_STATUS,           LK_CSR_TIMING_STATUS,
      LK_CSR_IRQ_RAW,     LK_CSR_PROFILE_MASK(3, 1), LK_RAS_IRQ_RAW,          LK_RAS_LOG_STATUS,
      LK_RAS_LOG_HEAD0,   LK_RAS_LOG_HEAD1,      LK_DEFECT_PROFILE_REFCOUNT(2), LK_DEFECT_PROFILE_BUSY,
      LK_DEFECT_ASSIGN_STATUS, LK_DEFECT_PROFILE_MASK(0, 0), LK_DEFECT_PROFILE_MASK(7, 3)};
  for (uint32_t a : read_only) {
    const uint32_t before = b.read(a);
    b.write(a, ~before, true);
    b.check_eq(b.read(a), before, "read-only register after write");
  }

  // Partial strobes into the forwarded windows
  const uint32_t threshold = b.read(LK_RAS_CE_THRESHOLD);
  b.write(LK_RAS_CE_THRESHOLD, 0x1234, true, 0x3);
  b.write(LK_RAS_CE_THRESHOLD, 0x1234, true, 0x0);
  b.check_eq(b.read(LK_RAS_CE_THRESHOLD), threshold, "CE_THRESHOLD after refused writes");
  b.write(LK_DEFECT_ASSIGN_SLOT, 0x55, true, 0x1);

  // Values that break a rule leave the register unchanged
  struct Bad {
    uint32_t addr;
    uint32_t value;
  };
  const std::vector<Bad> bad = {
      {LK_CSR_MAP_CFG, 7u << LK_CSR_MAP_CFG_GRANULE_SHIFT},
      {LK_CSR_MAP_CFG, 1025u << LK_CSR_MAP_CFG_CARVE_K_SHIFT},
      {LK_CSR_TIMING0, LK_CSR_TIMING0_RESET & ~LK_CSR_TIMING0_RP_MASK},
      {LK_CSR_TIMING2, (LK_CSR_TIMING2_RESET & ~LK_CSR_TIMING2_CCD_L_MASK) |
                           (1u << LK_CSR_TIMING2_CCD_L_SHIFT)},
      {LK_CSR_TIMING4, LK_CSR_TIMING4_RESET & ~LK_CSR_TIMING4_REFI_MASK},
      {LK_CSR_SCHED_CFG, LK_CSR_SCHED_CFG_RESET & ~LK_CSR_SCHED_CFG_AGE_CAP_MASK},
      {LK_CSR_SCHED_CFG, (LK_CSR_SCHED_CFG_RESET & ~LK_CSR_SCHED_CFG_WR_HIGH_MASK) |
                             (33u << LK_CSR_SCHED_CFG_WR_HIGH_SHIFT)},
      {LK_CSR_SCHED_CFG, (LK_CSR_SCHED_CFG_RESET & ~LK_CSR_SCHED_CFG_WR_LOW_MASK) |
                             (24u << LK_CSR_SCHED_CFG_WR_LOW_SHIFT)},
      {LK_CSR_ECC_CFG, 4},
  };
  for (const auto& x : bad) {
    const uint32_t before = b.read(x.addr);
    b.write(x.addr, x.value, true);
    b.check_eq(b.read(x.addr), before, "register after a refused value");
  }

  // The limits themselves are accepted
  b.write(LK_CSR_MAP_CFG, (6u << LK_CSR_MAP_CFG_GRANULE_SHIFT) | (1024u << LK_CSR_MAP_CFG_CARVE_K_SHIFT));
  b.write(LK_CSR_ECC_CFG, 3);
  b.write(LK_CSR_MAP_CFG, LK_CSR_MAP_CFG_RESET);
  b.write(LK_CSR_ECC_CFG, LK_CSR_ECC_CFG_RESET);

  // A write with no strobe changes nothing and is not an error
  b.write(LK_CSR_PD_IDLE, 0x1234, false, 0x0);
  b.check_eq(b.read(LK_CSR_PD_IDLE), LK_CSR_PD_IDLE_RESET, "PD_IDLE after empty write");
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  b.end();
}

void test_interrupts(Bench& b) {
  b.begin("interrupts");
  set_idle(b, true);
  b.top().init_done_i = 0;
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  b.write(LK_CSR_IRQ_ENABLE, 0);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), 0, "IRQ_RAW cleared");

  // Init done of all PCs latches INIT_DONE, not yet enabled
  b.top().init_done_i = (1u << kPcs) - 1;
  b.ticks(2);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), LK_CSR_IRQ_INIT_DONE_MASK, "IRQ_RAW after init done");
  b.check_eq(b.read(LK_CSR_IRQ_STATUS), 0, "IRQ_STATUS while disabled");
  b.check_eq(b.top().irq_o, 0, "irq_o while disabled");

  b.write(LK_CSR_IRQ_ENABLE, LK_CSR_IRQ_INIT_DONE_MASK);
  b.check_eq(b.read(LK_CSR_IRQ_STATUS), LK_CSR_IRQ_INIT_DONE_MASK, "IRQ_STATUS enabled");
  b.check_eq(b.top().irq_o, 1, "irq_o enabled");

  // Writing 0 leaves it, writing 1 clears it
  b.write(LK_CSR_IRQ_STATUS, 0);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), LK_CSR_IRQ_INIT_DONE_MASK, "IRQ_RAW after writing 0");
  b.write(LK_CSR_IRQ_STATUS, LK_CSR_IRQ_INIT_DONE_MASK, false, 0x2);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), LK_CSR_IRQ_INIT_DONE_MASK, "IRQ_RAW after a masked clear");
  b.write(LK_CSR_IRQ_STATUS, LK_CSR_IRQ_INIT_DONE_MASK);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), 0, "IRQ_RAW after clear");
  b.ticks(1);
  b.check_eq(b.top().irq_o, 0, "irq_o after clear");

  // A level of init done does not set it again
  b.ticks(5);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), 0, "IRQ_RAW stays clear");

  // RAS interrupt passes through and is cleared at its source
  b.write(LK_RAS_IRQ_ENABLE, LK_RAS_IRQ_SLOT_EXHAUSTED_MASK);
  b.write(LK_CSR_IRQ_ENABLE, LK_CSR_IRQ_RAS_MASK);
  b.top().slot_exhausted_i = 1;
  b.tick();
  b.top().slot_exhausted_i = 0;
  b.ticks(3);
  b.check_eq(b.read(LK_RAS_IRQ_RAW), LK_RAS_IRQ_SLOT_EXHAUSTED_MASK, "RAS_IRQ_RAW slot");
  b.check_eq(b.read(LK_CSR_IRQ_RAW), LK_CSR_IRQ_RAS_MASK, "IRQ_RAW.RAS");
  b.check_eq(b.top().irq_o, 1, "irq_o from RAS");
  b.write(LK_CSR_IRQ_STATUS, LK_CSR_IRQ_RAS_MASK);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), LK_CSR_IRQ_RAS_MASK, "IRQ_RAW.RAS not cleared here");
  b.write(LK_RAS_IRQ_STATUS, LK_RAS_IRQ_SLOT_EXHAUSTED_MASK);
  b.ticks(3);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), 0, "IRQ_RAW.RAS after clear at the source");
  b.check_eq(b.top().irq_o, 0, "irq_o after RAS clear");
  b.write(LK_RAS_IRQ_ENABLE, 0);
  b.write(LK_CSR_IRQ_ENABLE, 0);
  b.end();
}

void test_timing_apply(Bench& b) {
  b.begin("timing_apply");
  set_idle(b, true);
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  auto regs = reset_registers();

  // New values reach the shadow output at once
  const uint32_t t0 = (9u << LK_CSR_TIMING0_RCD_SHIFT) | (11u << LK_CSR_TIMING0_RP_SHIFT) |
                      (20u << LK_CSR_TIMING0_RAS_SHIFT) | (31u << LK_CSR_TIMING0_RC_SHIFT);
  b.write(LK_CSR_TIMING0, t0);
  regs[LK_CSR_TIMING0] = t0;
  const uint32_t t4 = (1000u << LK_CSR_TIMING4_REFI_SHIFT) | (200u << LK_CSR_TIMING4_RFCAB_SHIFT);
  b.write(LK_CSR_TIMING4, t4);
  regs[LK_CSR_TIMING4] = t4;
  check_outputs(b, regs, true);
  b.check_eq(b.top().timing_apply_req_o, 0, "no request before apply");

  // GO of 0, or without its strobe, does nothing
  b.write(LK_CSR_TIMING_APPLY, 0);
  b.write(LK_CSR_TIMING_APPLY, 1, false, 0xE);
  b.check_eq(b.read(LK_CSR_TIMING_STATUS), 0, "TIMING_STATUS after no-op writes");

  const uint32_t all = (1u << kPcs) - 1;
  b.write(LK_CSR_TIMING_APPLY, LK_CSR_TIMING_APPLY_GO_MASK);
  b.check_eq(b.top().timing_apply_req_o, all, "request to every PC");
  b.check_eq(b.read(LK_CSR_TIMING_STATUS), all, "TIMING_STATUS pending");

  // The shadow is locked while any PC has not taken it
  b.write(LK_CSR_TIMING1, LK_CSR_TIMING1_RESET, true);
  b.write(LK_CSR_TIMING0, LK_CSR_TIMING0_RESET, true);
  b.write(LK_CSR_TIMING_APPLY, 1, true);
  b.check_eq(b.read(LK_CSR_TIMING0), t0, "TIMING0 while pending");
  check_outputs(b, regs, true);

  // Acknowledge in a random order, one pulse each
  std::vector<unsigned> order;
  for (unsigned c = 0; c < kPcs; c++) order.push_back(c);
  std::shuffle(order.begin(), order.end(), b.rng());
  uint32_t pending = all;
  for (size_t i = 0; i < order.size(); i++) {
    b.ticks(static_cast<int>(b.random(20)));
    b.check_eq(b.read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_TIMING_APPLIED_MASK, 0,
               "TIMING_APPLIED before the last acknowledge");
    b.top().timing_apply_ack_i = 1u << order[i];
    b.tick();
    b.top().timing_apply_ack_i = 0;
    pending &= ~(1u << order[i]);
    b.top().eval();
    b.check_eq(b.top().timing_apply_req_o, pending, "request after acknowledge");
    b.check_eq(b.read(LK_CSR_TIMING_STATUS), pending, "TIMING_STATUS after acknowledge");
  }
  b.check_eq(b.read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_TIMING_APPLIED_MASK,
             LK_CSR_IRQ_TIMING_APPLIED_MASK, "TIMING_APPLIED after the last acknowledge");

  // Unlocked again
  for (uint32_t reg : kTimingRegs) b.write(reg, reset_registers().at(reg));
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  check_outputs(b, reset_registers(), true);
  b.end();
}

void test_map_hold(Bench& b) {
  b.begin("map_hold");
  set_idle(b, true);
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  auto regs = reset_registers();

  // Idle block: applied in the transfer
  const uint32_t v1 = (3u << LK_CSR_MAP_CFG_GRANULE_SHIFT) | LK_CSR_MAP_CFG_XOR_EN_MASK |
                      (100u << LK_CSR_MAP_CFG_CARVE_K_SHIFT);
  b.write(LK_CSR_MAP_CFG, v1);
  regs[LK_CSR_MAP_CFG] = v1;
  b.tick();
  check_outputs(b, regs, true);
  b.check_eq(b.top().map_hold_o, 0, "no hold once applied");
  b.check_eq(b.read(LK_CSR_MAP_STATUS), 0, "MAP_STATUS after apply");
  b.check_eq(b.read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_MAP_APPLIED_MASK, LK_CSR_IRQ_MAP_APPLIED_MASK,
             "MAP_APPLIED");
  b.write(LK_CSR_IRQ_STATUS, 0xF);

  // One busy PC holds the change
  b.top().pc_idle_i = ((1u << kPcs) - 1) & ~1u;
  const uint32_t v2 = (5u << LK_CSR_MAP_CFG_GRANULE_SHIFT) | LK_CSR_MAP_CFG_ORDER_MASK |
                      (7u << LK_CSR_MAP_CFG_CARVE_K_SHIFT);
  b.write(LK_CSR_MAP_CFG, v2);
  b.check_eq(b.top().map_hold_o, 1, "hold after the write");
  b.check_eq(b.read(LK_CSR_MAP_STATUS), LK_CSR_MAP_STATUS_PENDING_MASK, "MAP_STATUS pending");
  b.check_eq(b.read(LK_CSR_MAP_CFG), v2, "MAP_CFG reads the held value");
  b.ticks(50);
  check_outputs(b, regs, true);
  b.check_eq(b.top().map_hold_o, 1, "hold while busy");

  // A write without strobes does not start a change
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  b.write(LK_CSR_MAP_CFG, v2, false, 0x0);
  b.check_eq(b.read(LK_CSR_MAP_CFG), v2, "MAP_CFG after an empty write");

  // A second write replaces the held value; a busy port also holds it
  const uint32_t v3 = (1u << LK_CSR_MAP_CFG_GRANULE_SHIFT) | (512u << LK_CSR_MAP_CFG_CARVE_K_SHIFT);
  b.write(LK_CSR_MAP_CFG, v3);
  b.top().port_idle_i = ((1u << kPorts) - 1) & ~(1u << (kPorts - 1));
  b.top().pc_idle_i = (1u << kPcs) - 1;
  b.ticks(30);
  check_outputs(b, regs, true);
  b.check_eq(b.read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_MAP_APPLIED_MASK, 0, "no MAP_APPLIED yet");

  // Everything idle: applied in the next cycle
  set_idle(b, true);
  b.tick();
  b.top().eval();
  regs[LK_CSR_MAP_CFG] = v3;
  check_outputs(b, regs, true);
  b.check_eq(b.top().map_hold_o, 0, "hold released");
  b.check_eq(b.read(LK_CSR_MAP_STATUS), 0, "MAP_STATUS after apply");
  b.check_eq(b.read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_MAP_APPLIED_MASK, LK_CSR_IRQ_MAP_APPLIED_MASK,
             "MAP_APPLIED after release");

  // An empty write to an applied map holds nothing
  b.top().pc_idle_i = 0;
  b.write(LK_CSR_MAP_CFG, 0, false, 0x0);
  b.check_eq(b.top().map_hold_o, 0, "no hold after an empty write");
  b.check_eq(b.read(LK_CSR_MAP_STATUS), 0, "MAP_STATUS after an empty write");
  set_idle(b, true);

  // Toggle the idle inputs at random while a change is held
  for (int round = 0; round < 10; round++) {
    b.top().pc_idle_i = 0;
    const uint32_t v = (b.random(7) << LK_CSR_MAP_CFG_GRANULE_SHIFT) |
                       (b.random(1025) << LK_CSR_MAP_CFG_CARVE_K_SHIFT);
    b.write(LK_CSR_MAP_CFG, v);
    for (int i = 0; i < 40; i++) {
      b.top().pc_idle_i = b.random(1u << kPcs);
      b.top().port_idle_i = b.random(1u << kPorts);
      b.tick();
    }
    set_idle(b, true);
    b.ticks(2);
    regs[LK_CSR_MAP_CFG] = v;
    check_outputs(b, regs, true);
  }
  b.write(LK_CSR_MAP_CFG, LK_CSR_MAP_CFG_RESET);
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  b.end();
}

void test_windows(Bench& b) {
  b.begin("windows");
  // Wait states are checked by every access; here the data paths of both windows
  for (int i = 0; i < 50; i++) {
    const uint32_t v = static_cast<uint32_t>(b.rng()());
    b.write(LK_RAS_CE_THRESHOLD, v);
    b.check_eq(b.read(LK_RAS_CE_THRESHOLD), v, "CE_THRESHOLD");
    const uint32_t slot = v & LK_DEFECT_ASSIGN_SLOT_SLOT_MASK;
    b.write(LK_DEFECT_ASSIGN_SLOT, v);
    b.check_eq(b.read(LK_DEFECT_ASSIGN_SLOT), slot, "ASSIGN_SLOT");
  }

  // Back-to-back transfers without an idle cycle
  Vtb_csr_top& top = b.top();
  top.psel_i = 1;
  top.penable_i = 0;
  top.pwrite_i = 0;
  top.paddr_i = LK_CSR_ID;
  b.tick();
  top.penable_i = 1;
  top.eval();
  b.check_eq(top.pready_o, 1, "back-to-back first ready");
  b.check_eq(top.prdata_o, LK_CSR_ID_RESET, "back-to-back first data");
  b.tick();
  top.penable_i = 0;
  top.paddr_i = LK_RAS_CE_THRESHOLD;
  b.tick();
  top.penable_i = 1;
  top.eval();
  b.check_eq(top.pready_o, 0, "window wait state");
  b.tick();
  top.eval();
  b.check_eq(top.pready_o, 1, "window ready");
  b.tick();
  top.psel_i = 0;
  top.penable_i = 0;
  b.write(LK_RAS_CE_THRESHOLD, 0);
  b.end();
}

void compare_log(Bench& b, const char* where) {
  const uint32_t count = b.read(LK_RAS_LOG_STATUS);
  b.check_eq(count, b.ras.log.size(), where);
  b.check_eq(b.read(LK_RAS_LOG_DROPPED), b.ras.dropped, "LOG_DROPPED");
  for (unsigned c = 0; c < kPcs; c++) {
    b.check_eq(b.read(LK_RAS_CE_COUNT(c)), b.ras.ce[c], "CE_COUNT");
    b.check_eq(b.read(LK_RAS_UE_COUNT(c)), b.ras.ue[c], "UE_COUNT");
  }
}

void pop_and_compare(Bench& b, unsigned entries) {
  for (unsigned i = 0; i < entries && !b.ras.log.empty(); i++) {
    const LogEntry want = b.ras.log.front();
    const uint32_t head0 = b.read(LK_RAS_LOG_HEAD0);
    const uint32_t head1 = b.read(LK_RAS_LOG_HEAD1);
    b.check_eq(field(head0, LK_RAS_LOG_HEAD0_LINE_MASK, LK_RAS_LOG_HEAD0_LINE_SHIFT), want.line,
               "log line");
    b.check_eq(field(head0, LK_RAS_LOG_HEAD0_PC_MASK, LK_RAS_LOG_HEAD0_PC_SHIFT), want.pc,
               "log pc");
    b.check_eq(field(head0, LK_RAS_LOG_HEAD0_WORD_MASK, LK_RAS_LOG_HEAD0_WORD_SHIFT), want.word,
               "log word");
    b.check_eq(field(head0, LK_RAS_LOG_HEAD0_TYPE_MASK, LK_RAS_LOG_HEAD0_TYPE_SHIFT), want.type,
               "log type");
    b.check_eq(field(head1, LK_RAS_LOG_HEAD1_SYNDROME_MASK, LK_RAS_LOG_HEAD1_SYNDROME_SHIFT),
               want.syndrome, "log syndrome");
    b.check_eq(field(head1, LK_RAS_LOG_HEAD1_PROFILE_MASK, LK_RAS_LOG_HEAD1_PROFILE_SHIFT),
               want.profile, "log profile");
    b.check_eq(field(head1, LK_RAS_LOG_HEAD1_REQ_MASK, LK_RAS_LOG_HEAD1_REQ_SHIFT), want.req,
               "log req");
    b.write(LK_RAS_LOG_POP, LK_RAS_LOG_POP_GO_MASK);
    b.ras.log.pop_front();
    b.ticks(2);
    b.ras.drain();
  }
}

void test_error_log(Bench& b) {
  b.begin("error_log");
  b.write(LK_RAS_IRQ_STATUS, 0xF);

  // Sparse events fit the log
  b.events_on = true;
  b.event_rate = 0.02;
  b.ticks(static_cast<int>(600 / kPcs));
  b.events_on = false;
  b.ticks(kPcs + 4);
  std::printf("  sparse burst: %zu entries, %u dropped\n", b.ras.log.size(), b.ras.dropped);
  compare_log(b, "LOG_STATUS after sparse events");
  pop_and_compare(b, kLogDepth);
  compare_log(b, "LOG_STATUS after pops");

  // Dense events overflow it
  for (int round = 0; round < 4; round++) {
    b.events_on = true;
    b.event_rate = 0.5;
    b.ticks(40);
    b.events_on = false;
    b.ticks(kPcs + 4);
    std::printf("  dense burst %d: %zu entries, %u dropped\n", round, b.ras.log.size(),
                b.ras.dropped);
    compare_log(b, "LOG_STATUS after dense events");
    pop_and_compare(b, 5 + b.random(12));
    compare_log(b, "LOG_STATUS after some pops");
  }
  pop_and_compare(b, 64);
  b.check_eq(b.read(LK_RAS_LOG_HEAD0), 0, "LOG_HEAD0 when empty");
  b.write(LK_RAS_LOG_POP, 1);
  b.check_eq(b.read(LK_RAS_LOG_STATUS), 0, "pop of an empty log");

  // Interrupt sources latched during the bursts
  uint32_t raw = 0;
  if (b.ras.ue_seen) raw |= LK_RAS_IRQ_UE_MASK;
  if (b.ras.drop_seen) raw |= LK_RAS_IRQ_LOG_OVERFLOW_MASK;
  b.check_eq(b.read(LK_RAS_IRQ_RAW), raw, "RAS_IRQ_RAW after bursts");
  b.check(b.ras.drop_seen && b.ras.ue_seen, "bursts did not reach overflow and UE");
  b.write(LK_RAS_IRQ_ENABLE, LK_RAS_IRQ_LOG_OVERFLOW_MASK);
  b.check_eq(b.read(LK_RAS_IRQ_STATUS), raw & LK_RAS_IRQ_LOG_OVERFLOW_MASK, "RAS_IRQ_STATUS");
  b.write(LK_RAS_IRQ_STATUS, 0xF);
  b.write(LK_RAS_IRQ_ENABLE, 0);
  b.check_eq(b.read(LK_RAS_IRQ_RAW), 0, "RAS_IRQ_RAW after clear");
  b.ras.ue_seen = false;
  b.ras.drop_seen = false;
  b.end();
}

void test_counters(Bench& b) {
  b.begin("counters");
  b.write(LK_RAS_IRQ_STATUS, 0xF);

  // Saturation of the counters
  b.write(LK_RAS_CE_COUNT(0), 0xFFFFFFFDu);
  b.ras.ce[0] = 0xFFFFFFFDu;
  b.write(LK_RAS_UE_COUNT(kPcs - 1), 0xFFFFFFFEu);
  b.ras.ue[kPcs - 1] = 0xFFFFFFFEu;
  b.write(LK_RAS_LOG_DROPPED, 0xFFFFFFF0u);
  b.ras.dropped = 0xFFFFFFF0u;

  // Threshold a few events above the current count of PC 1 % NUM_PCS
  const unsigned pc = 1 % kPcs;
  const uint32_t threshold = b.ras.ce[pc] + 6;
  b.write(LK_RAS_CE_THRESHOLD, threshold);
  b.ras.threshold = threshold;
  b.events_on = true;
  b.event_rate = 0.6;
  b.ticks(120);
  b.events_on = false;
  b.ticks(kPcs + 4);
  compare_log(b, "LOG_STATUS with saturating counters");
  b.check_eq(b.ras.ce[0], 0xFFFFFFFFu, "model CE saturated");
  b.check_eq(b.ras.dropped, 0xFFFFFFFFu, "model LOG_DROPPED saturated");
  uint32_t raw = LK_RAS_IRQ_LOG_OVERFLOW_MASK;
  if (b.ras.ue_seen) raw |= LK_RAS_IRQ_UE_MASK;
  if (b.ras.threshold_seen) raw |= LK_RAS_IRQ_CE_THRESHOLD_MASK;
  b.check(b.ras.threshold_seen, "threshold not reached in the model");
  b.check_eq(b.read(LK_RAS_IRQ_RAW), raw, "RAS_IRQ_RAW with threshold");

  // A threshold below the count is never reached
  b.write(LK_RAS_IRQ_STATUS, 0xF);
  b.write(LK_RAS_CE_THRESHOLD, 5);
  b.ras.threshold = 5;
  b.ras.threshold_seen = false;
  for (unsigned c = 0; c < kPcs; c++) {
    b.write(LK_RAS_CE_COUNT(c), 10);
    b.ras.ce[c] = 10;
  }
  b.events_on = true;
  b.event_rate = 0.3;
  b.ticks(40);
  b.events_on = false;
  b.ticks(kPcs + 4);
  b.check(!b.ras.threshold_seen, "model reached a threshold below the count");
  b.check_eq(b.read(LK_RAS_IRQ_RAW) & LK_RAS_IRQ_CE_THRESHOLD_MASK, 0, "threshold below count");
  compare_log(b, "LOG_STATUS with a low threshold");

  // Threshold 0 disables it
  b.write(LK_RAS_IRQ_STATUS, 0xF);
  b.write(LK_RAS_CE_THRESHOLD, 0);
  b.ras.threshold = 0;
  for (unsigned c = 0; c < kPcs; c++) {
    b.write(LK_RAS_CE_COUNT(c), 0);
    b.ras.ce[c] = 0;
    b.write(LK_RAS_UE_COUNT(c), 0);
    b.ras.ue[c] = 0;
  }
  b.events_on = true;
  b.event_rate = 0.1;
  b.ticks(20);
  b.events_on = false;
  b.ticks(kPcs + 4);
  b.check_eq(b.read(LK_RAS_IRQ_RAW) & LK_RAS_IRQ_CE_THRESHOLD_MASK, 0, "threshold disabled");

  // Clean up
  b.write(LK_RAS_LOG_DROPPED, 0);
  b.ras.dropped = 0;
  compare_log(b, "LOG_STATUS before cleanup");
  pop_and_compare(b, 64);
  b.write(LK_RAS_IRQ_STATUS, 0xF);
  b.ras.ue_seen = false;
  b.ras.drop_seen = false;
  b.ras.threshold_seen = false;
  b.end();
}

void test_scrub(Bench& b) {
  b.begin("scrub");
  std::array<uint32_t, kPcs> start{};
  for (unsigned c = 0; c < kPcs; c++) {
    start[c] = c == 0 ? 0xFFFFFCu : b.random(1u << kLineBits);
    b.write(LK_RAS_SCRUB_ADDR(c), start[c]);
    b.write(LK_RAS_SCRUB_COUNT(c), 0);
    b.scrub[c] = Bench::ScrubTrack{};
    b.scrub[c].next_line = start[c];
  }
  b.scrub_env_on = true;
  b.ready_rate = 0.6;
  for (uint32_t interval : {40u, 7u, 1u}) {
    b.scrub_interval = interval;
    b.write(LK_RAS_SCRUB_INTERVAL, interval);
    b.ticks(800);
  }

  // Stop and let every scrub in flight return
  b.write(LK_RAS_SCRUB_INTERVAL, 0);
  b.scrub_interval = 0;
  b.ticks(200);
  for (unsigned c = 0; c < kPcs; c++) {
    const Bench::ScrubTrack& s = b.scrub[c];
    std::printf("  PC %u: %u scrubs accepted, %u returned\n", c, s.accepts, s.responses);
    b.check(s.accepts > 20, "PC %u scrubbed only %u lines", c, s.accepts);
    b.check(!s.outstanding, "PC %u scrub still in flight", c);
    b.check_eq(b.read(LK_RAS_SCRUB_COUNT(c)), s.responses, "SCRUB_COUNT");
    b.check_eq(b.read(LK_RAS_SCRUB_ADDR(c)), (start[c] + s.accepts) & ((1u << kLineBits) - 1),
               "SCRUB_ADDR");
  }
  const uint32_t before = b.scrub[0].accepts;
  b.ticks(300);
  b.check_eq(b.scrub[0].accepts, before, "no scrub with interval 0");

  // A request waiting at the PC has taken its line, and a write moves only later scrubs
  b.ready_rate = 0.0;
  b.write(LK_RAS_SCRUB_INTERVAL, 2);
  b.ticks(10);
  b.check_eq(b.top().maint_valid_o, (1u << kPcs) - 1, "scrubs waiting at every PC");
  const uint32_t waiting = b.scrub[0].next_line;
  b.check_eq(b.read(LK_RAS_SCRUB_ADDR(0)), (waiting + 1) & ((1u << kLineBits) - 1),
             "SCRUB_ADDR while a scrub waits");
  b.write(LK_RAS_SCRUB_ADDR(0), 0x123456);
  b.write(LK_RAS_SCRUB_INTERVAL, 0);
  b.ready_rate = 1.0;
  b.ticks(100);
  b.check_eq(b.scrub[0].next_line, (waiting + 1) & ((1u << kLineBits) - 1),
             "waiting scrub kept its line");
  b.check_eq(b.read(LK_RAS_SCRUB_ADDR(0)), 0x123456, "SCRUB_ADDR after the write");
  for (unsigned c = 0; c < kPcs; c++) b.scrub[c].next_line = b.read(LK_RAS_SCRUB_ADDR(c));
  b.scrub_env_on = false;
  b.end();
}

void test_maint_arbiter(Bench& b) {
  b.begin("maint_arbiter");
  for (unsigned c = 0; c < kPcs; c++) b.scrub[c].next_line = b.read(LK_RAS_SCRUB_ADDR(c));
  b.scrub_env_on = true;
  b.defect_driver_on = true;
  b.ready_rate = 0.5;
  b.scrub_interval = 3;
  b.write(LK_RAS_SCRUB_INTERVAL, 3);
  b.defect_accepts = 0;
  b.defect_priority_checks = 0;
  b.ticks(3000);
  b.defect_driver_on = false;
  b.write(LK_RAS_SCRUB_INTERVAL, 0);
  b.scrub_interval = 0;
  b.ticks(200);
  std::printf("  %u defect requests taken, %u priority cycles checked\n", b.defect_accepts,
              b.defect_priority_checks);
  b.check(b.defect_accepts > 100, "only %u defect requests taken", b.defect_accepts);
  b.scrub_env_on = false;
  b.end();
}

struct DefectModel {
  std::map<std::pair<uint32_t, uint32_t>, uint32_t> region;
  std::array<uint32_t, 8> refcount{};
  std::array<std::array<uint32_t, 4>, 8> mask{};
  DefectModel() {
    refcount[0] = LK_REGIONS_PER_PC * kPcs;
    for (uint32_t p = 0; p < 8; p++) {
      for (uint32_t w = 0; w < 4; w++) mask[p][w] = LK_PROFILE_MASK_RESET(p, w);
    }
  }
  uint32_t profile_of(uint32_t pc, uint32_t r) const {
    auto it = region.find({pc, r});
    return it == region.end() ? 0 : it->second;
  }
};

void compare_defect(Bench& b, const DefectModel& m) {
  uint32_t busy = 0;
  for (uint32_t p = 0; p < 8; p++) {
    b.check_eq(b.read(LK_DEFECT_PROFILE_REFCOUNT(p)), m.refcount[p], "PROFILE_REFCOUNT");
    if (m.refcount[p] != 0) busy |= 1u << p;
    for (uint32_t w = 0; w < 4; w++) {
      b.check_eq(get_bits(b.top().profile_mask_o, kRows * p + 32 * w, 32), m.mask[p][w],
                 "profile_mask_o");
    }
  }
  b.check_eq(b.read(LK_DEFECT_PROFILE_BUSY), busy, "PROFILE_BUSY");
  b.check_eq(get_bits(b.top().profile_busy_o, 0, 8), busy, "profile_busy_o");
}

void assign(Bench& b, DefectModel& m, uint32_t pc, uint32_t r, uint32_t profile, uint32_t slot) {
  b.write(LK_DEFECT_ASSIGN_SLOT, slot);
  const uint32_t value = (r << LK_DEFECT_ASSIGN_REGION_SHIFT) | (pc << LK_DEFECT_ASSIGN_PC_SHIFT) |
                         (profile << LK_DEFECT_ASSIGN_PROFILE_SHIFT);
  const bool legal = pc < kPcs;
  Vtb_csr_top& top = b.top();

  // Watch the region table write while the transfer runs
  Bench::ApbResult res;
  int writes = 0;
  top.psel_i = 1;
  top.penable_i = 0;
  top.pwrite_i = 1;
  top.paddr_i = LK_DEFECT_ASSIGN;
  top.pwdata_i = value;
  top.pstrb_i = 0xF;
  b.tick();
  top.penable_i = 1;
  for (int i = 0; i < 6; i++) {
    top.clk_i = 0;
    top.eval();
    if (top.region_wr_valid_o) {
      writes++;
      b.check_eq(top.region_wr_pc_o, pc, "region_wr_pc_o");
      b.check_eq(top.region_wr_idx_o, r, "region_wr_idx_o");
      b.check_eq(top.region_wr_profile_o, profile, "region_wr profile");
      b.check_eq(top.region_wr_slot_o, slot, "region_wr slot");
    }
    if (top.psel_i && top.pready_o) {
      res.error = top.pslverr_o;
      b.tick();
      top.psel_i = 0;
      top.penable_i = 0;
      continue;
    }
    b.tick();
  }
  b.check_eq(res.error, !legal, "ASSIGN pslverr");
  b.check_eq(writes, legal ? 1 : 0, "region table writes");
  if (!legal) return;
  const uint32_t old = m.profile_of(pc, r);
  m.refcount[old]--;
  m.refcount[profile]++;
  m.region[{pc, r}] = profile;
  b.check_eq(b.read(LK_DEFECT_ASSIGN), value, "ASSIGN readback");
}

void test_defect(Bench& b) {
  b.begin("defect");
  DefectModel m;
  compare_defect(b, m);

  // Install masks in the free profiles
  for (uint32_t p = 1; p <= 6; p++) {
    for (uint32_t w = 0; w < 4; w++) {
      const uint32_t v = static_cast<uint32_t>(b.rng()());
      b.write(LK_DEFECT_PROFILE_MASK(p, w), v);
      m.mask[p][w] = v;
      b.check_eq(b.read(LK_DEFECT_PROFILE_MASK(p, w)), v, "PROFILE_MASK readback");
      b.check_eq(b.read(LK_CSR_PROFILE_MASK(p, w)), v, "CSR profile readback");
    }
  }
  for (uint32_t w = 0; w < 4; w++) {
    b.write(LK_DEFECT_PROFILE_MASK(0, w), 0x12345678u, true);
    b.write(LK_DEFECT_PROFILE_MASK(7, w), 0, true);
  }
  compare_defect(b, m);

  // A used profile refuses writes until its last region leaves
  assign(b, m, kPcs - 1, 5, 3, 0x77);
  compare_defect(b, m);
  b.write(LK_DEFECT_PROFILE_MASK(3, 2), 0xDEADBEEFu, true);
  b.check_eq(b.read(LK_DEFECT_PROFILE_MASK(3, 2)), m.mask[3][2], "used profile unchanged");
  assign(b, m, 0, 5, 3, 0x78);
  assign(b, m, kPcs - 1, 5, 0, 0);
  b.write(LK_DEFECT_PROFILE_MASK(3, 2), 0xDEADBEEFu, true);
  assign(b, m, 0, 5, 6, 0x79);
  b.write(LK_DEFECT_PROFILE_MASK(3, 2), 0xDEADBEEFu);
  m.mask[3][2] = 0xDEADBEEFu;
  compare_defect(b, m);

  // Same profile again leaves the counts alone
  assign(b, m, 0, 5, 6, 0x80);
  compare_defect(b, m);

  // A PC that the build does not have
  if (kPcs < 8) assign(b, m, kPcs, 1, 2, 0);

  // Random assignments over a few regions, checked against the model
  for (int i = 0; i < 150; i++) {
    const uint32_t pc = b.random(kPcs);
    const uint32_t r = b.random(4) == 0 ? (LK_REGIONS_PER_PC - 1 - b.random(3)) : b.random(6);
    assign(b, m, pc, r, b.random(8), b.random(1u << 16));
    if (i % 10 == 0) compare_defect(b, m);
    const uint32_t p = 1 + b.random(6);
    const uint32_t w = b.random(4);
    const uint32_t v = static_cast<uint32_t>(b.rng()());
    const bool free = m.refcount[p] == 0;
    b.write(LK_DEFECT_PROFILE_MASK(p, w), v, !free);
    if (free) m.mask[p][w] = v;
  }
  compare_defect(b, m);
  b.end();
}

void test_resets(Bench& b) {
  b.begin("resets");

  // Access held through reset: its setup fell in reset, so one wait state
  b.write(LK_RAS_CE_THRESHOLD, 0x99);
  b.write(LK_CSR_PD_IDLE, 0x4321);
  Vtb_csr_top& top = b.top();
  top.pwrite_i = 0;
  top.paddr_i = LK_CSR_PD_IDLE;
  b.reset(4, true);
  Bench::ApbResult r = b.apb(false, LK_CSR_PD_IDLE, 0, 0, true);
  b.check_eq(r.waits, 1, "wait states of an access held through reset");
  b.check_eq(r.data, LK_CSR_PD_IDLE_RESET, "PD_IDLE after reset");
  b.check_eq(r.error, 0, "no error after reset");

  // Setup in the first cycle after reset
  b.reset(3, false);
  r = b.apb(false, LK_RAS_CE_THRESHOLD, 0, 0);
  b.check_eq(r.waits, 1, "first window access after reset");
  b.check_eq(r.data, LK_RAS_CE_THRESHOLD_RESET, "CE_THRESHOLD after reset");
  b.reset(2, false);
  r = b.apb(true, LK_CSR_PD_IDLE, 0x55, 0xF);
  b.check_eq(r.waits, 0, "first local write after reset");
  b.check_eq(b.read(LK_CSR_PD_IDLE), 0x55, "first write after reset landed");

  // Reset in the middle of a forwarded write, with changes pending everywhere
  set_idle(b, true);
  wait_table_clear(b);
  b.top().pc_idle_i = 0;
  b.write(LK_CSR_MAP_CFG, 5u << LK_CSR_MAP_CFG_GRANULE_SHIFT);
  b.write(LK_CSR_TIMING_APPLY, 1);
  b.write(LK_RAS_SCRUB_INTERVAL, 2);
  b.events_on = true;
  b.ticks(30);
  b.events_on = false;
  top.psel_i = 1;
  top.penable_i = 0;
  top.pwrite_i = 1;
  top.paddr_i = LK_DEFECT_ASSIGN;
  top.pwdata_i = 1u << LK_DEFECT_ASSIGN_PROFILE_SHIFT;
  top.pstrb_i = 0xF;
  b.tick();
  top.penable_i = 1;
  b.tick();
  b.reset(3, false);
  b.ras = RasModel{};
  set_idle(b, true);
  b.check_eq(top.map_hold_o, 0, "map hold after reset");
  b.check_eq(top.timing_apply_req_o, 0, "apply request after reset");
  b.check_eq(b.read(LK_CSR_MAP_STATUS), 0, "MAP_STATUS after reset");
  b.check_eq(b.read(LK_CSR_TIMING_STATUS), 0, "TIMING_STATUS after reset");
  b.check_eq(b.read(LK_RAS_LOG_STATUS), 0, "LOG_STATUS after reset");
  b.check_eq(b.read(LK_RAS_SCRUB_INTERVAL), 0, "SCRUB_INTERVAL after reset");
  for (unsigned c = 0; c < kPcs; c++) {
    b.check_eq(b.read(LK_RAS_CE_COUNT(c)), 0, "CE_COUNT after reset");
  }
  // Events on every PC in one cycle enter the log in PC order after reset
  b.events_on = true;
  b.event_rate = 1.0;
  b.tick();
  b.events_on = false;
  b.ticks(kPcs + 2);
  b.check_eq(b.ras.log.size(), kPcs, "model log after one full cycle of events");
  compare_log(b, "LOG_STATUS after simultaneous events");
  pop_and_compare(b, kPcs);

  b.check_eq(b.read(LK_DEFECT_ASSIGN_STATUS), 1, "table clear restarts");
  b.write(LK_DEFECT_ASSIGN, 0, true);
  wait_table_clear(b);
  b.check_eq(b.read(LK_DEFECT_PROFILE_REFCOUNT(0)), LK_REGIONS_PER_PC * kPcs, "refcount reset");
  b.check_eq(b.read(LK_DEFECT_PROFILE_REFCOUNT(1)), 0, "refcount 1 reset");
  b.ticks(50);
  b.check_eq(top.maint_valid_o, 0, "no scrub after reset");
  check_outputs(b, reset_registers(), true);
  b.end();
}

// Hand-driven APB transfer
struct CycleAccess {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  int setup_cycle = -1;
  bool done = false;
  bool error = false;
  uint32_t data = 0;
  int ready_cycle = -1;
};

// Drive one cycle of it and sample PREADY before the edge
void drive_cycle(Bench& b, CycleAccess& access, int cycle) {
  Vtb_csr_top& top = b.top();
  if (cycle == access.setup_cycle) {
    top.psel_i = 1;
    top.penable_i = 0;
    top.pwrite_i = access.write;
    top.paddr_i = access.addr;
    top.pwdata_i = access.write ? access.wdata : 0;
    top.pstrb_i = access.write ? access.strb : 0;
  } else if (cycle > access.setup_cycle && !access.done) {
    top.penable_i = 1;
  } else {
    top.psel_i = 0;
    top.penable_i = 0;
  }
  top.clk_i = 0;
  top.eval();
  if (top.psel_i && top.penable_i && top.pready_o) {
    access.done = true;
    access.error = top.pslverr_o;
    access.data = top.prdata_o;
    access.ready_cycle = cycle;
  }
}

void test_error_wait_states(Bench& b) {
  b.begin("error_wait_states");
  set_idle(b, true);

  // Check wait states of refused transfers
  struct Case {
    const char* what;
    bool write;
    uint32_t addr;
    uint8_t strb;
  };
  const std::vector<Case> decoded = {
      {"controller hole read", false, 0x0008, 0xF},
      {"controller hole write", true, 0x00B0, 0xF},
      {"controller unaligned read", false, 0x0013, 0xF},
      {"controller read-only write", true, LK_CSR_ID, 0xF},
      {"controller profile mask write", true, LK_CSR_PROFILE_MASK(7, 3), 0xF},
      {"RAS hole read", false, 0x100C, 0xF},
      {"RAS hole write", true, 0x1FFC, 0xF},
      {"RAS read-only write", true, LK_RAS_LOG_STATUS, 0xF},
      {"defect hole read", false, 0x2100, 0xF},
      {"defect read-only write", true, LK_DEFECT_PROFILE_BUSY, 0xF},
  };
  const uint32_t threshold = b.read(LK_RAS_CE_THRESHOLD);
  const uint32_t interval = b.read(LK_RAS_SCRUB_INTERVAL);
  const uint32_t slot = b.read(LK_DEFECT_ASSIGN_SLOT);
  for (const auto& c : decoded) {
    const Bench::ApbResult r = b.apb(c.write, c.addr, 0xA5A5A5A5u, c.strb);
    b.check(r.error, "%s at 0x%04x: no pslverr", c.what, c.addr);
    b.check_eq(r.waits, Bench::expected_waits(c.addr), c.what);
  }

  // Check unaligned and partial-strobe transfers to the forwarded windows, which the sub-bus cannot carry
  // but which still take the one wait state of their window
  const std::vector<Case> uncarried = {
      {"RAS unaligned read", false, 0x1002, 0xF},
      {"RAS partial strobe", true, LK_RAS_CE_THRESHOLD, 0x7},
      {"RAS empty strobe", true, LK_RAS_SCRUB_INTERVAL, 0x0},
      {"defect unaligned write", true, 0x2001, 0xF},
      {"defect partial strobe", true, LK_DEFECT_ASSIGN_SLOT, 0xE},
  };
  for (const auto& c : uncarried) {
    const Bench::ApbResult r = b.apb(c.write, c.addr, 0xA5A5A5A5u, c.strb);
    b.check(r.error, "%s at 0x%04x: no pslverr", c.what, c.addr);
    b.check_eq(r.waits, 1, c.what);
  }
  for (uint32_t pc = kPcs; pc < 8; pc++) {
    const Bench::ApbResult r = b.apb(false, LK_RAS_SCRUB_ADDR(pc), 0, 0);
    b.check(r.error, "SCRUB_ADDR of absent PC %u: no pslverr", pc);
    b.check_eq(r.waits, 1, "wait states of an absent PC's register");
  }

  // Check the forwarded registers
  b.check_eq(b.read(LK_RAS_CE_THRESHOLD), threshold, "CE_THRESHOLD after refused writes");
  b.check_eq(b.read(LK_RAS_SCRUB_INTERVAL), interval, "SCRUB_INTERVAL after refused writes");
  b.check_eq(b.read(LK_DEFECT_ASSIGN_SLOT), slot, "ASSIGN_SLOT after refused writes");
  b.end();
}

void test_back_to_back(Bench& b) {
  b.begin("back_to_back");
  set_idle(b, true);

  // Chain transfers without idle cycles
  struct Step {
    bool write;
    uint32_t addr;
    uint32_t data;
    bool error;
  };
  const uint32_t threshold = 0x0BADF00Du;
  const uint32_t slot = 0x1357u;
  const uint32_t pd_idle = 0x2468u;
  const std::vector<Step> steps = {
      {true, LK_RAS_CE_THRESHOLD, threshold, false},
      {false, LK_RAS_CE_THRESHOLD, threshold, false},
      {true, LK_CSR_PD_IDLE, pd_idle, false},
      {false, LK_CSR_PD_IDLE, pd_idle, false},
      {true, LK_DEFECT_ASSIGN_SLOT, slot, false},
      {false, LK_CSR_ID, LK_CSR_ID_RESET, false},
      {false, LK_DEFECT_ASSIGN_SLOT, slot, false},
      {true, LK_CSR_ID, 0, true},
      {false, LK_RAS_CE_THRESHOLD, threshold, false},
      {true, 0x1FFC, 0, true},
      {false, LK_CSR_PD_IDLE, pd_idle, false},
  };
  Vtb_csr_top& top = b.top();
  for (size_t i = 0; i < steps.size(); i++) {
    const Step& s = steps[i];
    top.psel_i = 1;
    top.penable_i = 0;
    top.pwrite_i = s.write;
    top.paddr_i = s.addr;
    top.pwdata_i = s.write ? s.data : 0;
    top.pstrb_i = s.write ? 0xF : 0;
    b.tick();
    top.penable_i = 1;
    int waits = 0;
    for (;;) {
      top.clk_i = 0;
      top.eval();
      if (top.pready_o || waits > kMaxWaits) break;
      b.tick();
      waits++;
    }
    b.check_eq(waits, Bench::expected_waits(s.addr), "back-to-back wait states");
    b.check_eq(top.pslverr_o, s.error, "back-to-back pslverr");
    if (!s.write && !s.error) b.check_eq(top.prdata_o, s.data, "back-to-back read data");
    b.tick();
  }
  top.psel_i = 0;
  top.penable_i = 0;
  b.write(LK_RAS_CE_THRESHOLD, 0);
  b.write(LK_CSR_PD_IDLE, LK_CSR_PD_IDLE_RESET);
  b.write(LK_DEFECT_ASSIGN_SLOT, 0);
  b.end();
}

void test_pending_locks(Bench& b) {
  b.begin("pending_locks");
  set_idle(b, true);
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  const uint32_t all = (1u << kPcs) - 1;

  // Lock timing registers during an apply
  b.write(LK_CSR_TIMING_APPLY, LK_CSR_TIMING_APPLY_GO_MASK);
  b.check_eq(b.read(LK_CSR_TIMING_APPLY), 0, "TIMING_APPLY reads zero while pending");
  for (uint32_t reg : kTimingRegs) {
    b.write(reg, reset_registers().at(reg), true);
    b.write(reg, reset_registers().at(reg), true, 0x1);
  }
  b.write(LK_CSR_TIMING_APPLY, LK_CSR_TIMING_APPLY_GO_MASK, true);
  b.check_eq(b.read(LK_CSR_TIMING_STATUS), all, "TIMING_STATUS while locked");

  // Write other registers meanwhile
  b.write(LK_CSR_PD_IDLE, 0x77);
  b.check_eq(b.read(LK_CSR_PD_IDLE), 0x77, "PD_IDLE during a timing apply");
  b.write(LK_CSR_PD_IDLE, LK_CSR_PD_IDLE_RESET);
  b.top().timing_apply_ack_i = all;
  b.tick();
  b.top().timing_apply_ack_i = 0;
  b.check_eq(b.read(LK_CSR_TIMING_STATUS), 0, "TIMING_STATUS after every acknowledge");
  b.check_eq(b.read(LK_CSR_TIMING_APPLY), 0, "TIMING_APPLY reads zero after the apply");
  const uint32_t t6 = (5u << LK_CSR_TIMING6_XP_SHIFT) | (12u << LK_CSR_TIMING6_RL_SHIFT) |
                      (6u << LK_CSR_TIMING6_WL_SHIFT);
  b.write(LK_CSR_TIMING6, t6);
  b.check_eq(b.read(LK_CSR_TIMING6), t6, "TIMING6 unlocked");
  b.write(LK_CSR_TIMING6, LK_CSR_TIMING6_RESET);

  // Refuse bad values while a map change is held
  b.top().pc_idle_i = 0;
  const uint32_t held = (2u << LK_CSR_MAP_CFG_GRANULE_SHIFT) | (40u << LK_CSR_MAP_CFG_CARVE_K_SHIFT);
  b.write(LK_CSR_MAP_CFG, held);
  b.write(LK_CSR_MAP_CFG, 7u << LK_CSR_MAP_CFG_GRANULE_SHIFT, true);
  b.write(LK_CSR_MAP_CFG, 0x7FFu << LK_CSR_MAP_CFG_CARVE_K_SHIFT, true, 0xC);
  b.check_eq(b.read(LK_CSR_MAP_CFG), held, "held MAP_CFG after refused writes");
  b.check_eq(b.read(LK_CSR_MAP_STATUS), LK_CSR_MAP_STATUS_PENDING_MASK, "MAP_STATUS still pending");

  // Merge a byte write into the held value
  const uint32_t merged = (held & ~0xFFu) | LK_CSR_MAP_CFG_ORDER_MASK | 4u;
  b.write(LK_CSR_MAP_CFG, 0xFFFF0000u | LK_CSR_MAP_CFG_ORDER_MASK | 4u, false, 0x1);
  b.check_eq(b.read(LK_CSR_MAP_CFG), merged, "held MAP_CFG after a byte write");
  set_idle(b, true);
  b.ticks(2);
  auto regs = reset_registers();
  regs[LK_CSR_MAP_CFG] = merged;
  check_outputs(b, regs, true);
  b.check_eq(b.read(LK_CSR_MAP_STATUS), 0, "MAP_STATUS after apply");
  b.write(LK_CSR_MAP_CFG, LK_CSR_MAP_CFG_RESET);
  b.ticks(2);
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  check_outputs(b, reset_registers(), true);
  b.end();
}

void test_irq_timing(Bench& b) {
  b.begin("irq_timing");
  set_idle(b, true);
  Vtb_csr_top& top = b.top();
  const uint32_t all = (1u << kPcs) - 1;
  top.init_done_i = 0;
  b.write(LK_CSR_IRQ_ENABLE, 0);
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), 0, "IRQ_RAW before the timing checks");

  // Latch TIMING_APPLIED while disabled
  b.write(LK_CSR_TIMING_APPLY, LK_CSR_TIMING_APPLY_GO_MASK);
  top.timing_apply_ack_i = all;
  b.tick();
  top.timing_apply_ack_i = 0;
  b.ticks(2);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), LK_CSR_IRQ_TIMING_APPLIED_MASK, "TIMING_APPLIED latched");
  b.check_eq(top.irq_o, 0, "irq_o with the source disabled");

  // Watch irq_o rise after the enable
  CycleAccess enable;
  enable.write = true;
  enable.addr = LK_CSR_IRQ_ENABLE;
  enable.wdata = LK_CSR_IRQ_TIMING_APPLIED_MASK;
  enable.setup_cycle = 0;
  std::vector<int> irq;
  for (int cycle = 0; cycle < 5; cycle++) {
    drive_cycle(b, enable, cycle);
    irq.push_back(top.irq_o);
    b.tick();
  }
  b.check(enable.done && !enable.error, "IRQ_ENABLE write did not complete");
  b.check_eq(enable.ready_cycle, 1, "IRQ_ENABLE access cycle");
  b.check_eq(irq[1], 0, "irq_o in the access cycle");
  b.check_eq(irq[2], 0, "irq_o in the cycle IRQ_STATUS sets");
  b.check_eq(irq[3], 1, "irq_o one cycle after IRQ_STATUS");

  // Watch irq_o fall after the clear
  CycleAccess clear;
  clear.write = true;
  clear.addr = LK_CSR_IRQ_STATUS;
  clear.wdata = LK_CSR_IRQ_TIMING_APPLIED_MASK;
  clear.setup_cycle = 0;
  irq.clear();
  for (int cycle = 0; cycle < 5; cycle++) {
    drive_cycle(b, clear, cycle);
    irq.push_back(top.irq_o);
    b.tick();
  }
  b.check_eq(irq[1], 1, "irq_o in the clearing access cycle");
  b.check_eq(irq[2], 1, "irq_o in the cycle IRQ_STATUS clears");
  b.check_eq(irq[3], 0, "irq_o one cycle after the clear");
  b.write(LK_CSR_IRQ_ENABLE, 0);

  // Race the last acknowledge against a clear
  const int access_cycle = 4;
  for (int shift = -1; shift <= 1; shift++) {
    b.write(LK_CSR_IRQ_STATUS, 0xF);
    b.write(LK_CSR_TIMING_APPLY, LK_CSR_TIMING_APPLY_GO_MASK);
    CycleAccess w1c;
    w1c.write = true;
    w1c.addr = LK_CSR_IRQ_STATUS;
    w1c.wdata = LK_CSR_IRQ_TIMING_APPLIED_MASK;
    w1c.setup_cycle = access_cycle - 1;
    for (int cycle = 0; cycle < access_cycle + 4; cycle++) {
      top.timing_apply_ack_i = cycle == access_cycle + shift ? all : 0;
      drive_cycle(b, w1c, cycle);
      b.tick();
    }
    top.timing_apply_ack_i = 0;
    b.check_eq(w1c.ready_cycle, access_cycle, "IRQ_STATUS clear access cycle");
    const uint32_t want = shift >= 0 ? LK_CSR_IRQ_TIMING_APPLIED_MASK : 0;
    const uint32_t got = b.read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_TIMING_APPLIED_MASK;
    b.check(got == want, "acknowledge %d cycle(s) from the clear: TIMING_APPLIED 0x%x, want 0x%x",
            shift, got, want);
    b.check_eq(b.read(LK_CSR_TIMING_STATUS), 0, "TIMING_STATUS after the acknowledge");
  }

  // Clear INIT_DONE while it is disabled
  top.init_done_i = all;
  b.ticks(3);
  b.check_eq(b.read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_INIT_DONE_MASK, LK_CSR_IRQ_INIT_DONE_MASK,
             "INIT_DONE latched");
  b.write(LK_CSR_IRQ_STATUS, LK_CSR_IRQ_INIT_DONE_MASK);
  b.check_eq(b.read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_INIT_DONE_MASK, 0, "INIT_DONE cleared while disabled");
  top.init_done_i = all & ~1u;
  b.ticks(3);
  b.check_eq(b.read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_INIT_DONE_MASK, 0, "INIT_DONE with a PC not done");
  top.init_done_i = 0;
  b.write(LK_CSR_IRQ_STATUS, 0xF);
  b.check_eq(b.read(LK_CSR_IRQ_RAW), 0, "IRQ_RAW at the end");
  b.end();
}

void test_reset_after_writes(Bench& b) {
  b.begin("reset_after_writes");
  set_idle(b, true);
  b.top().init_done_i = 0;

  // Move every register off its reset value
  std::map<uint32_t, uint32_t> moved;
  for (const auto& f : kTimingFields) {
    moved[f.reg] |= ((f.default_value + 1) << f.shift) & f.mask;
  }
  moved[LK_CSR_INIT_CTRL] = 0;
  moved[LK_CSR_MAP_CFG] = (2u << LK_CSR_MAP_CFG_GRANULE_SHIFT) | LK_CSR_MAP_CFG_ORDER_MASK |
                          LK_CSR_MAP_CFG_XOR_EN_MASK | (9u << LK_CSR_MAP_CFG_CARVE_K_SHIFT);
  moved[LK_CSR_SCHED_CFG] = (100u << LK_CSR_SCHED_CFG_AGE_CAP_SHIFT) |
                            (20u << LK_CSR_SCHED_CFG_WR_HIGH_SHIFT) |
                            (4u << LK_CSR_SCHED_CFG_WR_LOW_SHIFT);
  moved[LK_CSR_REFRESH_CFG] = LK_CSR_REFRESH_CFG_ALL_BANK_MASK;
  moved[LK_CSR_POWER_CFG] = 0;
  moved[LK_CSR_PD_IDLE] = 0x1111;
  moved[LK_CSR_SR_IDLE] = 0x22222;
  moved[LK_CSR_ECC_CFG] = 2;
  moved[LK_CSR_MAINT_CFG] = 17;
  moved[LK_CSR_CCOL_IDLE] = 0x333;
  moved[LK_CSR_IRQ_ENABLE] = 0xF;
  b.check(registers_legal(moved), "moved values break the write rules");
  for (const auto& r : rw_registers()) {
    b.check(moved.at(r.addr) != r.reset, "%s was not moved off its reset value", r.name);
    b.write(r.addr, moved.at(r.addr));
    b.check_eq(b.read(r.addr), moved.at(r.addr), r.name);
  }
  b.ticks(2);
  check_outputs(b, moved, true);

  // Reset and compare with the header
  b.reset(3, false);
  b.ras = RasModel{};
  set_idle(b, true);
  for (const auto& r : rw_registers()) b.check_eq(b.read(r.addr), r.reset, r.name);
  check_outputs(b, reset_registers(), true);
  b.check_eq(b.top().irq_o, 0, "irq_o after reset");
  wait_table_clear(b);
  b.end();
}

void test_status_sampling(Bench& b) {
  b.begin("status_sampling");
  set_idle(b, true);
  Vtb_csr_top& top = b.top();

  // Change the inputs between setup and access; the setup cycle's value must be read
  for (int round = 0; round < 20; round++) {
    uint32_t power_setup = 0;
    uint32_t power_access = 0;
    for (unsigned c = 0; c < kPcs; c++) {
      power_setup |= b.random(4) << (2 * c);
      power_access |= b.random(4) << (2 * c);
    }
    const uint32_t temp_setup = b.random(4);
    const uint32_t temp_access = (temp_setup + 1 + b.random(3)) & 3u;
    if (power_access == power_setup) power_access ^= 1u;

    CycleAccess power;
    power.addr = LK_CSR_POWER_STATUS;
    power.setup_cycle = 0;
    CycleAccess temp;
    temp.addr = LK_CSR_TEMP;
    temp.setup_cycle = 0;
    for (CycleAccess* access : {&power, &temp}) {
      for (int cycle = 0; cycle < 3; cycle++) {
        set_bits(top.power_state_i, 0, 2 * kPcs, cycle == 0 ? power_setup : power_access);
        top.temp_i = cycle == 0 ? temp_setup : temp_access;
        drive_cycle(b, *access, cycle);
        b.tick();
      }
    }
    b.check_eq(power.ready_cycle, 1, "POWER_STATUS access cycle");
    b.check_eq(power.data, power_setup, "POWER_STATUS from the setup cycle");
    b.check_eq(temp.ready_cycle, 1, "TEMP access cycle");
    b.check_eq(temp.data, temp_setup, "TEMP from the setup cycle");
  }
  top.power_state_i = 0;
  top.temp_i = 0;
  b.end();
}

void test_reset_held_windows(Bench& b) {
  b.begin("reset_held_windows");
  set_idle(b, true);
  Vtb_csr_top& top = b.top();

  // Hold one transfer of each kind through reset and finish it after reset
  struct Held {
    const char* what;
    bool write;
    uint32_t addr;
    uint32_t data;
    uint32_t reset;
    int waits;
  };
  const std::vector<Held> held = {
      {"RAS read", false, LK_RAS_CE_THRESHOLD, 0, LK_RAS_CE_THRESHOLD_RESET, 2},
      {"defect read", false, LK_DEFECT_ASSIGN_SLOT, 0, LK_DEFECT_ASSIGN_SLOT_RESET, 2},
      {"controller write", true, LK_CSR_PD_IDLE, 0x0135, LK_CSR_PD_IDLE_RESET, 1},
      {"RAS write", true, LK_RAS_CE_THRESHOLD, 0x0246, LK_RAS_CE_THRESHOLD_RESET, 2},
      {"defect write", true, LK_DEFECT_ASSIGN_SLOT, 0x0357, LK_DEFECT_ASSIGN_SLOT_RESET, 2},
  };
  for (const auto& h : held) {
    b.write(h.addr, h.reset ^ 0x11u);
    top.pwrite_i = h.write;
    top.paddr_i = h.addr;
    top.pwdata_i = h.data;
    top.pstrb_i = 0xF;
    b.reset(3, true);
    b.ras = RasModel{};
    const Bench::ApbResult r = b.apb(h.write, h.addr, h.data, 0xF, true);
    b.check(!r.error, "%s held through reset: pslverr", h.what);
    b.check_eq(r.waits, h.waits, h.what);
    if (h.write) {
      b.check_eq(b.read(h.addr), h.data, h.what);
    } else {
      b.check_eq(r.data, h.reset, h.what);
    }
  }
  b.write(LK_CSR_PD_IDLE, LK_CSR_PD_IDLE_RESET);
  b.write(LK_RAS_CE_THRESHOLD, LK_RAS_CE_THRESHOLD_RESET);
  b.write(LK_DEFECT_ASSIGN_SLOT, LK_DEFECT_ASSIGN_SLOT_RESET);
  wait_table_clear(b);
  b.end();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::printf("register testbench: %u ports, %u PCs, seed 0x%llx\n", kPorts, kPcs,
              static_cast<unsigned long long>(kSeed));
  Bench b;
  set_idle(b, true);
  b.top().init_done_i = 0;
  b.top().temp_i = 0;
  b.top().power_state_i = 0;

  test_header_defaults(b);
  test_reset_values(b);
  test_status_inputs(b);
  test_read_write(b);
  test_slverr(b);
  test_interrupts(b);
  test_timing_apply(b);
  test_map_hold(b);
  test_windows(b);
  test_error_log(b);
  test_counters(b);
  test_scrub(b);
  test_maint_arbiter(b);
  test_defect(b);
  test_resets(b);
  test_error_wait_states(b);
  test_back_to_back(b);
  test_pending_locks(b);
  test_irq_timing(b);
  test_reset_after_writes(b);
  test_status_sampling(b);
  test_reset_held_windows(b);
  lk::write_coverage("csr");
  return b.summary();
}
