// Scheduler unit testbench
#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <numeric>
#include <queue>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_sched_top.h"
#include "sched_model.h"
#include "timing_check.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace sched {
namespace {

enum Group {
  kTiming,
  kBankState,
  kOrder,
  kCompletion,
  kRetry,
  kEnqueue,
  kBound,
  kDirection,
  kMasking,
  kFields,
  kCcol,
  kAssert,
  kGroups
};

const char* const kGroupNames[kGroups] = {"timing",     "bank state",       "line order",
                                          "completion", "retry and poison", "enqueue and occupancy",
                                          "age and progress bounds", "pick and direction", "hold, block and aux",
                                          "command fields", "check-column lines", "RTL assertions"};

// Stop at the first failure when LK_STOP_ON_FAIL=1, as mutant runs set it
bool stop_on_fail() {
  static const bool stop = [] {
    const char* value = std::getenv("LK_STOP_ON_FAIL");
    return value != nullptr && std::strcmp(value, "1") == 0;
  }();
  return stop;
}

// An urgent entry needs at most three column phases (PRE, ACT, column: about 64 cycles each with
// tFAW and turnaround), two decodes and a drain of 32 writes, so 512 cycles bound the oldest entry.
constexpr int64_t kOldestBound = 512;
// Each older entry may take the oldest bound plus a per-bank refresh (block, REFPB and tRFCpb).
constexpr int64_t kEntryBound = kOldestBound + 256;
constexpr int64_t kTurnReads = 4;
// Cycles past MAINT_CFG.AGE_CAP in which a maintenance read issues (microarchitecture chapter, Maintenance
// cap). The bench checks the bound without the 64 more that each row closed by an older entry adds.
constexpr int64_t kMaintReadBound = 64;
// Cycles that an urgent read gives the forced turns to writes before it goes ahead of them. The bench sees
// both sides up to two cycles before the scheduler's registered copies do, so the read's share is taken to
// start that much early.
constexpr int64_t kTurnYield = 32;
constexpr int64_t kShareSlack = 2;
constexpr int kTurnLines = 16;
constexpr int kBatchSize = 6;
constexpr int64_t kDr2Bound = 4096;
constexpr int64_t kDr3Bound = 1024;
constexpr int kReadyLowLimit = 16;
constexpr int kAuxWaitLimit = 8;
// A staged aux command waits only for the commands of its capture cycle and the one after, of which a
// write before a precharge takes longest (WL + 2 + tWR), plus one cycle each for the two clash checks
constexpr int kStageLimit = kWl + 2 + kWr + 4;
constexpr int kPickRun = 3;
constexpr int kIdleLimit = 8;
constexpr int kStarveLimit = 64;
constexpr int kDrainWindow = 8;
constexpr int kUrgentSettle = 4;
// Cycles by which the stand-in for an oldest entry that waits on its line flag lags that flag
constexpr int64_t kStandInLag = 8;
constexpr int kStatusLag = 3;
constexpr int64_t kResetCycles = 210;
constexpr int64_t kDrainLimit = 30000;
constexpr int kPrintLimit = 4;
constexpr int kIdDelay = 8;
// Check-column cache seen by the scheduler: slot accesses at depth D after the column command, a fill
// landing 3 cycles after its slot access (the cycle of its rd_done here), and the flags of a line sampled
// by the scheduler 3 cycles before the column command
constexpr int64_t kSlotDepth = kRdDoneDelay - 3;
constexpr int64_t kOkLag = 3;
constexpr int64_t kReleaseDelay = kSlotDepth + 3;
constexpr int64_t kFillEnterLimit = 4;
constexpr int kCcolLines = 64;
constexpr int64_t kNever = INT64_MAX / 4;

// A full write and then a partial write of each line in turn, one pair per period, with a read of another
// bank queued behind the first pair. The lines of a bank share one row or take a row each.
struct ChainEpisode {
  int lines;
  int banks;
  int period;
  bool own_rows;
  int64_t stream;
};
constexpr ChainEpisode kChainEpisodes[] = {{4, 1, 8, true, 3000},    {4, 4, 8, false, 3000},
                                           {16, 4, 12, true, 12000},  {16, 16, 6, false, 3000},
                                           {48, 3, 7, true, 3000},    {48, 16, 8, false, 3000},
                                           {48, 48, 10, false, 3000}};

// Reads of one line at a fixed interval behind a full write of that line, with a read of another row of its
// bank queued once the write has passed the age cap
struct ForwardEpisode {
  int interval;
  int64_t victim_at;
  int64_t stream;
};
constexpr ForwardEpisode kForwardEpisodes[] = {{2, 1000, 12000}, {2, 3000, 8000}};
constexpr int64_t kForwardEarlyAt = 2;

// Once a request has reached the age cap, each entry ahead of it and then the request itself take at most
// 512 cycles as the urgent head. The margin covers the entry register, the pick and the output register.
constexpr int64_t kHeadBound = 512;
constexpr int64_t kHeadMargin = 8;

std::string text(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text(const char* format, ...) {
  char buf[640];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buf, sizeof(buf), format, args);
  va_end(args);
  return buf;
}

bool bit(uint64_t mask, int b) { return (mask >> b) & 1u; }
uint64_t one(int b) { return uint64_t{1} << b; }

std::string line_text(uint32_t addr) {
  return text("b%d r%d c%d", bank_of(addr), row_of(addr), col_of(addr));
}

struct Outputs {
  int row_cmd = 0, row_bank = 0, row_row = 0;
  int col_cmd = 0, col_bank = 0, col_col = 0;
  int kind = 0, entry = 0, port = 0, tag = 0, buf = 0, profile = 0;
  bool retry = false, poison = false;
  uint32_t addr = 0;
  int host_free = 0;
  int unpin_valid = 0;
  int unpin_line[2] = {};
  uint32_t ccol = 0;
  uint64_t bank_pending = 0;
  bool empty = false, inflight = false;
  uint64_t open = 0, act_ok = 0, pre_ok = 0, rd_ok = 0, wr_ok = 0, refpb_ok = 0;
  bool prea_ok = false, refab_ok = false, pde_ok = false, pdx_ok = false, sre_ok = false, srx_ok = false;
  bool ready[kSources] = {};
  bool aux_ready = false;
};

struct AuxRequest {
  bool valid = false;
  int cmd = kRowNop;
  int bank = 0;
  int job = -1;
};

struct AuxJob {
  enum Type { kRefpb, kRefab, kPowerDown, kSelfRefresh } type = kRefpb;
  int id = 0;
  int bank = 0;
  int state = -1;
  int64_t since = 0;
  int hold_len = 0;
};

constexpr int kRefreshJobs = 4;

struct ReadReturn {
  int64_t due;
  int64_t seq;
  int index;
  bool ue;
  bool ce;
  bool held;
};

// Check-column line as the cache reports it
struct CcolLine {
  enum State { kAbsent, kFilling, kPresent } state = kAbsent;
  int pins = 0;
  int64_t read_ok_from = kNever;
  int64_t write_ok_from = kNever;
  int64_t landed_at = kNever;
  bool dirty = false;
};

struct UnpinExpect {
  int64_t cycle;
  int slot;
  int line;
  int64_t seq;
};

struct SourceState {
  bool valid = false;
  Request req;
};

// Per-cycle summary kept for the window checks
struct CycleRecord {
  int issuable_writes = 0;
  int loose_writes = 0;
  bool write_ready = false;
  bool plain_ready = false;
  bool turn_possible = false;
  bool urgent_write = false;
  bool urgent = false;
  bool maint_turn = false;
  bool urgent_read = false;
  bool share_wait = false;
  bool stall = false;
  bool hold = false;
  uint64_t block = 0;
  AuxRequest aux_issued;
  int live = 0;
  int live_before = 0;  // live entries enqueued before this cycle
  int inflight = 0;
  bool accepted = false;
  uint64_t live_banks = 0;
  uint64_t need_banks = 0;
  int64_t acc[kSources] = {};
  int64_t comp[kSources] = {};
  int64_t host_done = 0;
  int64_t host_freed = 0;
  uint64_t read_ok = 0;
  uint64_t write_ok = 0;
  bool wb_wait = false;
  // Banks in which an entry may stand in for the oldest entry, and the oldest such entry of each
  uint64_t stand_banks = 0;
  std::array<int64_t, kBanks> stand_first{};
};

struct Figures {
  int64_t entries[kKinds] = {};
  int64_t columns = 0, forwards = 0, host_retries = 0, repeats = 0, poisons = 0, clean_scrubs = 0, failed_scrubs = 0;
  int64_t aux[kRowSrx + 1] = {};
  int64_t max_wait = 0, max_oldest = 0, max_turn = 0, max_maint_wait = 0, max_aux_wait = 0, max_stage_wait = 0;
  int64_t window_cycles = 0, window_columns = 0;
  int64_t unused_acts = 0, chained = 0, chained_forwards = 0, drain_cycles = 0, max_bound_use = 0;
  int64_t pinned = 0, pinned_reads = 0, pinned_writes = 0, held_replays = 0, fill_retries = 0, unpins = 0;
  int64_t evictions = 0, wb_then_fill = 0, ok_waits = 0, fill_full = 0, head_flag_waits = 0;
  int64_t wb_waits = 0, wb_wait_cycles = 0, wb_forced = 0;
  int64_t freed_write = 0, freed_partial = 0, freed_read = 0;
  int64_t maint_reads = 0, max_maint_read = 0, max_batch_reads = 0, aux_retired = 0;
  int64_t share_reads = 0;
};

class Bench {
 public:
  Bench(const StreamConfig& cfg, int argc, char** argv)
      : cfg_(cfg), rng_(cfg.seed), timing_(0), context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->randSeed(int(cfg.seed % 1000000) + 1);
    context_->errorLimit(stop_on_fail() ? 1 : 1000000);
    context_->assertOn(false);
    top_.reset(new Vtb_sched_top(context_.get(), "top"));
    index_owner_.fill(-1);
    id_owner_.assign(kIds, -1);
    for (int id = 0; id < kIds; id++) id_free_.push_back(id);
    std::fill(std::begin(slot_ready_), std::end(slot_ready_), INT64_MAX);
    std::fill(std::begin(slot_owner_), std::end(slot_owner_), int64_t{-1});
    std::fill(std::begin(slot_busy_), std::end(slot_busy_), false);
    std::fill(std::begin(slot_free_at_), std::end(slot_free_at_), int64_t{0});
    std::fill(std::begin(refpb_at_), std::end(refpb_at_), INT64_MIN / 4);
    build_lines();
  }

  void run();
  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  // Checks
  void pass(Group g) { checks_[g]++; }
  void fail(Group g, int64_t cycle, const std::string& message) {
    checks_[g]++;
    fails_[g]++;
    if (fails_[g] <= kPrintLimit) {
      std::printf("FAIL seed %llu %s cycle %lld [%s]: %s\n", (unsigned long long)cfg_.seed, cfg_.name.c_str(),
                  (long long)cycle, kGroupNames[g], message.c_str());
    } else if (fails_[g] == kPrintLimit + 1) {
      std::printf("FAIL seed %llu %s [%s]: further failures of this group not printed\n",
                  (unsigned long long)cfg_.seed, cfg_.name.c_str(), kGroupNames[g]);
    }
    std::fflush(stdout);
    if (stop_on_fail()) {
      std::printf("sched: stopped at the first failure\n");
      std::fflush(stdout);
      std::exit(1);
    }
  }
  void expect(Group g, bool ok, int64_t cycle, const std::function<std::string()>& message) {
    if (ok) pass(g);
    else fail(g, cycle, message());
  }

  // Stimulus
  void build_lines();
  uint32_t pick_addr();
  int alloc_id();
  int alloc_wds(int64_t t);
  int alloc_maint(int64_t t);
  int pick_kind(std::initializer_list<std::pair<int, int>> weights);
  bool make_host(int64_t t, Request& r);
  bool make_cb(int64_t t, Request& r);
  bool make_maint(int64_t t, Request& r);
  void pin(int64_t t, Request& r);
  uint32_t line_addr(int line) const;
  void update_lines(int64_t t);
  bool ok_run(const Entry& e, Need n, int64_t from, int64_t to) const;
  void check_unpins(int64_t t, const Outputs& o);
  void plan_sources(int64_t t);
  void plan_pulses(int64_t t, bool traffic);
  void present_lines(int64_t t, bool traffic);
  AuxRequest plan_aux(int64_t t, const Outputs& o, bool traffic);
  void aux_accepted(int64_t t, const AuxRequest& req);
  void take_aux_answer(int64_t t, const Outputs& o);
  void check_stage(int64_t t, const Outputs& o);
  int episode_count() const;
  bool episodes_finished() const;
  void plan_episode(int64_t t);
  void start_episode(int64_t t);
  void finish_episode(int64_t t);
  std::string episode_text() const;
  void victim_read(int64_t t, const Entry& e);
  void check_victim(int64_t t);

  // DUT access
  Outputs sample();
  void sample_ready(Outputs& o);
  void drive(const AuxRequest& aux);
  void probe_ready(int64_t t, const Outputs& o);
  void tick();

  // Model
  bool deps_done(const Entry& e, int64_t t, bool strict) const;
  bool eligible(const Entry& e, Need n, int64_t t, bool strict = true) const;
  bool row_eligible(const Entry& e, int64_t t) const;
  int64_t pending_write_target(const Entry& e) const;
  void compute_runs(int64_t t, const Outputs& o);
  bool waited_on(const Entry& w, int64_t t) const;
  void plan_wb_wait(int64_t t);
  bool older_urgent_in_bank(const Entry& e, int64_t t) const;
  bool maint_urgent(const Entry& e, int64_t t) const;
  bool head_waits_on_flag(int64_t t) const;
  bool may_stand_in(const Entry& x) const;
  void plan_stand_in(int64_t t);
  void check_maint(int64_t t);
  void process_outputs(int64_t t, const Outputs& o);
  void process_row(int64_t t, const Outputs& o, bool aux);
  void process_column(int64_t t, const Outputs& o);
  void process_forward(int64_t t, const Outputs& o);
  Entry* match(int64_t t, const Outputs& o);
  void check_pick(int64_t t, const Entry& e, const Outputs& o, bool read);
  void count_turn_reads(int64_t t);
  void timing_step(int64_t t, const Outputs& o, bool aux);
  void check_enqueue(int64_t t, const Outputs& o, bool accepted[kSources]);
  void apply_inputs(int64_t t);
  void enqueue(int64_t t, const Request& r);
  int64_t forward_source(int64_t target) const;
  void complete(Entry& e, int64_t t, bool decoded = false);
  void cycle_checks(int64_t t, const Outputs& o);
  void check_status(int64_t t, const Outputs& o);
  bool stall_all(int64_t t) const;
  bool stall_bank(int64_t t, int bank) const;
  void cycle(bool traffic);
  void trace(int64_t t, const Outputs& o, bool accepted[kSources]);
  void final_checks();
  void report();

  StreamConfig cfg_;
  tb::Rng rng_;
  tb::TimingChecker timing_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_sched_top> top_;
  int64_t now_ = 0;

  // Stimulus state
  SourceState src_[kSources];
  std::vector<uint32_t> hot_lines_;
  std::vector<int> wide_rows_;
  int64_t stream_line_ = 0;
  std::deque<int> id_free_;
  std::vector<std::pair<int64_t, int>> id_release_;
  int64_t slot_ready_[kMergeSlots];
  int64_t slot_owner_[kMergeSlots];
  bool slot_busy_[kMergeSlots];
  int64_t slot_free_at_[kMergeSlots];
  std::priority_queue<std::pair<int64_t, int>, std::vector<std::pair<int64_t, int>>, std::greater<>> buf_queue_;
  std::deque<ReadReturn> rd_queue_;
  std::priority_queue<int64_t, std::vector<int64_t>, std::greater<>> pool_queue_;
  bool drive_buf_ = false, drive_rd_ = false, drive_pool_ = false;
  int drive_buf_idx_ = 0;
  ReadReturn drive_rd_item_{};

  // Directed patterns
  int dr2_bank_ = 0;
  int dr2_left_ = 0;
  std::vector<int64_t> dr2_set_;
  int64_t dr2_last_enq_ = -1;
  int64_t dr2_count_ = 0;
  int dr2_episodes_ = 0;
  int dr3_step_ = 0;
  uint32_t dr3_line_ = 0;
  int64_t dr3_next_ = 0;
  std::vector<int64_t> dr3_reads_;
  int dr3_pairs_ = 0;
  int batch_left_ = 0;
  std::vector<int64_t> batch_set_;
  int64_t batch_next_ = 0;
  int64_t batch_all_write_ = -1;
  int64_t batch_plain_reads_ = 0;
  int batches_ = 0;
  int turn_bank_ = 0;
  std::vector<uint32_t> turn_lines_;
  int turn_next_ = 0;
  bool turn_partial_ = false;
  int64_t turn_read_ = -1;
  int turn_reads_done_ = 0;

  // Unbounded-wait episodes, with the read whose wait is bounded (the victim)
  int episode_ = 0;
  int episode_phase_ = 0;  // 0 idle, 1 streaming, 2 draining
  int64_t episode_start_ = 0;
  int64_t episode_stop_ = 0;
  int64_t episode_step_ = 0;
  int episodes_done_ = 0;
  std::vector<uint32_t> chain_lines_;
  int chain_banks_ = 0;
  uint32_t victim_addr_ = 0;
  bool victim_sent_ = false;
  int64_t victim_seq_ = -1;
  int64_t victim_bound_ = 0;
  int64_t victim_rd_ = -1;
  bool victim_reported_ = false;
  uint32_t fwd_line_ = 0;
  uint32_t fwd_early_addr_ = 0;
  bool fwd_early_sent_ = false;
  int64_t next_request_ = 0;
  int64_t fwd_write_seq_ = -1;
  std::vector<int64_t> fwd_reads_;

  // Cache lookup waiting for a writeback
  bool wb_wait_ = false;
  int64_t wb_wait_seq_ = -1;

  // Auxiliary requester
  std::deque<AuxJob> jobs_;
  int next_job_id_ = 0;
  int refpb_bank_ = 0;
  int64_t next_refpb_ = 0;
  int64_t next_refab_ = 0;
  int64_t hold_until_ = 0;
  bool power_hold_ = false;
  bool hold_ = false;
  uint64_t block_ = 0;
  std::vector<std::pair<int, int64_t>> block_pulses_;
  AuxRequest aux_req_;
  AuxRequest aux_sent_;    // presented in the last cycle
  AuxRequest aux_staged_;  // taken and not yet in the row slot
  int64_t aux_staged_at_ = 0;
  int64_t aux_stage_wait_ = 0;
  bool hold_prev_ = false;
  int64_t refab_at_ = INT64_MIN / 4, srx_at_ = INT64_MIN / 4, pdx_at_ = INT64_MIN / 4;
  int64_t refpb_at_[kBanks];
  bool powered_down_ = false;
  uint64_t act_unused_ = 0;

  // Queue model
  std::vector<Entry> entries_;
  std::vector<int64_t> live_;
  std::unordered_map<uint32_t, std::vector<int64_t>> line_entries_;
  std::unordered_map<uint32_t, int64_t> seq_version_, dram_version_;
  int64_t next_version_ = 1;
  std::array<int64_t, kQueueDepth> index_owner_;
  std::vector<int64_t> id_owner_;
  int live_count_[kSources] = {};
  int host_write_live_ = 0;
  int64_t acc_total_[kSources] = {};
  int64_t comp_total_[kSources] = {};
  int64_t host_done_ = 0;
  int64_t host_freed_ = 0;
  int credit_ = kPoolDepth;
  int inflight_ = 0;
  std::vector<CycleRecord> rec_;
  std::vector<int64_t> recent_done_;

  // Window checks
  std::vector<int64_t> turn_writers_;
  int64_t oldest_seq_ = -1;
  int64_t oldest_count_ = 0;
  bool oldest_reported_ = false;
  int64_t urgent_seq_ = -1, urgent_since_ = -1;
  int64_t urgent_seq_prev_ = -1, urgent_since_prev_ = -1;
  int64_t share_run_ = 0;
  int idle_run_ = 0;
  int64_t idle_seq_ = -1;
  int starve_run_ = 0;
  int64_t aux_wait_ = 0;
  int ready_low_[kSources] = {};
  int64_t maint_wait_ = 0;

  // Check-column lines
  std::array<CcolLine, kCcolLines> lines_{};
  std::deque<Request> cb_fifo_;
  std::vector<UnpinExpect> unpin_due_;
  std::vector<std::pair<int64_t, int>> release_due_;
  int ff_line_ = -1;
  bool ff_hold_ = false;
  int64_t ff_released_ = -1;
  int64_t ff_taken_ = -1;
  enum FillHitsStep { kFhIdle, kFhPartial, kFhEvict, kFhMaint, kFhRead };
  int fh_step_ = kFhIdle;
  int64_t fh_next_ = 0;
  int fh_episodes_ = 0;

  int64_t checks_[kGroups] = {};
  int64_t fails_[kGroups] = {};
  size_t captured_seen_ = 0;
  Figures fig_;
  int passed_ = 0, failed_ = 0;
};

// Stimulus

void Bench::build_lines() {
  std::vector<int> banks;
  while (int(banks.size()) < cfg_.hot_banks) {
    const int b = int(rng_.range(0, kBanks - 1));
    if (std::find(banks.begin(), banks.end(), b) == banks.end()) banks.push_back(b);
  }
  for (int b : banks) {
    for (int r = 0; r < cfg_.hot_rows; r++) {
      const int row = int(rng_.range(0, 16383));
      for (int c = 0; c < cfg_.hot_cols; c++) hot_lines_.push_back(make_addr(row, b, int(rng_.range(0, 15))));
    }
  }
  for (int b = 0; b < kBanks; b++) wide_rows_.push_back(int(rng_.range(0, 16000)));
  dr2_bank_ = int(rng_.range(0, kBanks - 1));

  // Choose the read bank and the streamed lines of the other banks
  if (cfg_.pattern == Pattern::kUrgentTurn) {
    turn_bank_ = int(rng_.range(0, kBanks - 1));
    while (int(turn_lines_.size()) < kTurnLines) {
      const int b = int(rng_.range(0, kBanks - 1));
      const uint32_t addr = make_addr(wide_rows_[b], b, int(rng_.range(0, 15)));
      if (b == turn_bank_ || std::find(turn_lines_.begin(), turn_lines_.end(), addr) != turn_lines_.end()) continue;
      turn_lines_.push_back(addr);
    }
  }
}

uint32_t Bench::pick_addr() {
  AddrMode mode = cfg_.mode;
  if (mode == AddrMode::kMixed) mode = rng_.chance(0.5) ? AddrMode::kHot : AddrMode::kWide;
  switch (mode) {
    case AddrMode::kHot:
      return hot_lines_[rng_.range(0, int64_t(hot_lines_.size()) - 1)];
    case AddrMode::kWide: {
      const int b = int(rng_.range(0, kBanks - 1));
      return make_addr(wide_rows_[b] + int(rng_.range(0, 3)), b, int(rng_.range(0, 15)));
    }
    case AddrMode::kCcolBanks: {
      const int b = bank_of(line_addr(int(rng_.range(0, cfg_.ccol_lines - 1))));
      return make_addr(wide_rows_[b], b, int(rng_.range(0, 15)));
    }
    case AddrMode::kStream: {
      // Follow the default map, with the group in L[3:0], the column in L[7:4] and the bank in L[9:8]
      const int64_t l = stream_line_++;
      const int group = int(l & 15), col = int((l >> 4) & 15), ba = int((l >> 8) & 3);
      const int row = int((l >> 10) & 16383);
      return make_addr(row, group * 4 + ba, col);
    }
    default:
      return make_addr(int(rng_.range(0, 16383)), int(rng_.range(0, kBanks - 1)), int(rng_.range(0, 15)));
  }
}

int Bench::alloc_id() {
  if (id_free_.empty()) return -1;
  const int64_t pick = rng_.range(0, std::min<int64_t>(7, int64_t(id_free_.size()) - 1));
  const int id = id_free_[pick];
  id_free_.erase(id_free_.begin() + pick);
  return id;
}

int Bench::alloc_wds(int64_t t) {
  int found = -1, seen = 0;
  for (int s = 0; s < kWdsSlots; s++) {
    if (slot_busy_[s] || slot_free_at_[s] > t) continue;
    if (rng_.range(0, seen++) == 0) found = s;
  }
  if (found >= 0) {
    slot_busy_[found] = true;
    slot_ready_[found] = INT64_MAX;
    slot_owner_[found] = -1;
  }
  return found;
}

int Bench::alloc_maint(int64_t t) {
  for (int s = kWdsSlots; s < kMergeSlots; s++) {
    if (slot_busy_[s] || slot_free_at_[s] > t) continue;
    slot_busy_[s] = true;
    slot_ready_[s] = INT64_MAX;
    slot_owner_[s] = -1;
    return s;
  }
  return -1;
}

int Bench::pick_kind(std::initializer_list<std::pair<int, int>> weights) {
  int total = 0;
  for (const auto& w : weights) total += w.second;
  if (total <= 0) return -1;
  int64_t draw = rng_.range(0, total - 1);
  for (const auto& w : weights) {
    if (draw < w.second) return w.first;
    draw -= w.second;
  }
  return -1;
}

bool Bench::make_host(int64_t t, Request& r) {
  enum { kChoiceNone, kChoiceStream, kChoiceVictim, kChoiceEarly } choice = kChoiceNone;
  r = Request{};
  r.source = kSrcHost;
  r.created = t;
  r.kind = pick_kind({{kHostRd, cfg_.w_host_rd}, {kHostWr, cfg_.w_host_wr}, {kHostRmw, cfg_.w_host_rmw}});
  r.addr = pick_addr();

  // Let directed patterns choose their own requests
  if (cfg_.pattern == Pattern::kDr2) {
    r.kind = kHostRd;
    if (dr2_left_ > 0 && rng_.chance(0.5)) {
      r.kind = kHostRmw;
      r.addr = make_addr(wide_rows_[dr2_bank_] + int(rng_.range(0, 3)), dr2_bank_, int(rng_.range(0, 15)));
    } else if (!dr2_set_.empty() && rng_.chance(0.15)) {
      r.addr = entries_[dr2_set_[rng_.range(0, int64_t(dr2_set_.size()) - 1)]].req.addr;
    } else {
      r.addr = make_addr(int(rng_.range(0, 16383)), int(rng_.range(0, kBanks - 1)), int(rng_.range(0, 15)));
    }
  } else if (cfg_.pattern == Pattern::kDr3) {
    r.kind = kHostRd;
    if (dr3_step_ == 1) {
      r.kind = kHostRmw;
      r.addr = dr3_line_;
    } else if (dr3_step_ == 2) {
      r.addr = dr3_line_;
    } else {
      int b = int(rng_.range(0, kBanks - 1));
      if (b == bank_of(dr3_line_)) b = (b + 1) % kBanks;
      r.addr = make_addr(wide_rows_[b], b, int(rng_.range(0, 15)));
    }
  } else if (cfg_.pattern == Pattern::kFillHits) {
    // Send row hits, mostly to the bank of line 0's check column, and now and then a partial write or a read
    // that pins line 0, its data in that bank or in the other one
    const int fill_bank = bank_of(line_addr(0)), other_bank = bank_of(line_addr(1));
    r.kind = kHostRd;
    if (fh_step_ == kFhPartial || fh_step_ == kFhRead) {
      const int b = fh_episodes_ % 2 == 0 ? fill_bank : other_bank;
      if (fh_step_ == kFhPartial) r.kind = kHostRmw;
      r.addr = make_addr(wide_rows_[b] + 1, b, int(rng_.range(0, 15)));
    } else {
      const int b = rng_.chance(0.75) ? fill_bank : other_bank;
      r.addr = make_addr(wide_rows_[b], b, int(rng_.range(0, 15)));
      }
  } else if (cfg_.pattern == Pattern::kUrgentTurn) {
    // Keep one read of the read bank queued, and stream a full write and then a partial write of each line
    if (turn_read_ < 0) {
      r.kind = kHostRd;
      r.addr = make_addr(int(rng_.range(0, 16383)), turn_bank_, int(rng_.range(0, 15)));
    } else {
      r.kind = turn_partial_ ? kHostRmw : kHostWr;
      r.addr = turn_lines_[turn_next_];
      }
  } else if (cfg_.pattern == Pattern::kPartialChain) {
    if (episode_phase_ != 1) return false;
    if (episode_step_ == 2 && !victim_sent_) {
      r.kind = kHostRd;
      r.addr = victim_addr_;
      choice = kChoiceVictim;
    } else {
      if (episode_step_ % 2 == 0 && t < next_request_) return false;
      r.kind = episode_step_ % 2 == 0 ? kHostWr : kHostRmw;
      r.addr = chain_lines_[(episode_step_ / 2) % int64_t(chain_lines_.size())];
      choice = kChoiceStream;
    }
  } else if (cfg_.pattern == Pattern::kForwardChain) {
    if (episode_phase_ != 1) return false;
    r.kind = kHostRd;
    if (episode_step_ == 0) {
      r.kind = kHostWr;
      r.addr = fwd_line_;
      choice = kChoiceStream;
    } else if (!fwd_early_sent_ && t >= episode_start_ + kForwardEarlyAt) {
      r.addr = fwd_early_addr_;
      choice = kChoiceEarly;
    } else if (!victim_sent_ && t >= episode_start_ + kForwardEpisodes[episode_].victim_at) {
      r.addr = victim_addr_;
      choice = kChoiceVictim;
    } else if (t >= next_request_) {
      r.addr = fwd_line_;
      choice = kChoiceStream;
    } else {
      return false;
    }
  } else if (cfg_.pattern == Pattern::kPerfRandom || cfg_.pattern == Pattern::kPerfStream ||
             cfg_.pattern == Pattern::kMaintAge || cfg_.pattern == Pattern::kFillFull ||
             cfg_.pattern == Pattern::kMaintRead || cfg_.pattern == Pattern::kMigrateBatch) {
    r.kind = kHostRd;
  }
  if (r.kind < 0) return false;

  int slot = -1;
  if (is_host_write(r.kind)) {
    slot = alloc_wds(t);
    if (slot < 0) return false;
  }
  const int id = alloc_id();
  if (id < 0) {
    if (slot >= 0) slot_busy_[slot] = false;
    return false;
  }
  r.port = id / 64;
  r.tag = id % 64;
  r.buf = slot >= 0 ? slot : int(rng_.range(0, kMergeSlots - 1));
  r.profile = int(rng_.range(0, 7));
  r.new_profile = int(rng_.range(0, 7));
  if (slot >= 0) buf_queue_.push({t + rng_.range(0, cfg_.data_delay_max), slot});
  if (cfg_.pattern == Pattern::kDr2 && r.kind == kHostRmw) dr2_left_--;
  if (cfg_.pattern == Pattern::kDr3 && dr3_step_ > 0) dr3_step_ = dr3_step_ == 1 ? 2 : 0;
  if (cfg_.pattern == Pattern::kUrgentTurn && r.kind != kHostRd) {
    if (turn_partial_) turn_next_ = (turn_next_ + 1) % kTurnLines;
    turn_partial_ = !turn_partial_;
  }

  // Advance the episode past the request just made
  if (choice == kChoiceStream) {
    if (cfg_.pattern == Pattern::kPartialChain && episode_step_ % 2 == 0)
      next_request_ = t + kChainEpisodes[episode_].period;
    if (cfg_.pattern == Pattern::kForwardChain && episode_step_ > 0)
      next_request_ = t + kForwardEpisodes[episode_].interval;
    episode_step_++;
  }
  if (choice == kChoiceVictim) victim_sent_ = true;
  if (choice == kChoiceEarly) fwd_early_sent_ = true;
  pin(t, r);
  if (cfg_.pattern == Pattern::kFillHits && fh_step_ == kFhPartial) fh_step_ = kFhEvict;
  if (cfg_.pattern == Pattern::kFillHits && fh_step_ == kFhRead) {
    fh_step_ = kFhIdle;
    fh_episodes_++;
  }
  return true;
}

bool Bench::make_cb(int64_t t, Request& r) {
  r = Request{};
  r.source = kSrcCb;
  r.created = t;
  r.kind = pick_kind({{kCbFill, cfg_.w_fill}, {kCbWb, cfg_.w_wb}});
  if (r.kind < 0) return false;
  const int id = alloc_id();
  if (id < 0) return false;
  r.addr = pick_addr();
  r.port = id / 64;
  r.tag = id % 64;
  r.buf = int(rng_.range(0, kMergeSlots - 1));
  r.profile = int(rng_.range(0, 7));
  r.new_profile = int(rng_.range(0, 7));
  return true;
}

bool Bench::make_maint(int64_t t, Request& r) {
  r = Request{};
  r.source = kSrcMaint;
  r.created = t;
  r.kind = pick_kind({{kScrub, cfg_.w_scrub},
                      {kMigrate, cfg_.w_migrate},
                      {kMaintRd, cfg_.w_maint_rd},
                      {kMaintWr, cfg_.w_maint_wr},
                      {kRawRd, cfg_.w_raw_rd},
                      {kRawWr, cfg_.w_raw_wr}});
  if (cfg_.pattern == Pattern::kMigrateBatch) {
    if (batch_left_ == 0) return false;
    r.kind = kMigrate;
  }
  if (cfg_.pattern == Pattern::kFillHits) {
    if (fh_step_ != kFhMaint) return false;
    r.kind = kMaintRd;
  }
  if (r.kind < 0) return false;
  const int slot = alloc_maint(t);
  if (slot < 0) return false;
  const int id = alloc_id();
  if (id < 0) {
    slot_busy_[slot] = false;
    return false;
  }
  r.addr = pick_addr();
  if (cfg_.pattern == Pattern::kFillHits) {
    const int b = bank_of(line_addr(0));
    r.addr = make_addr(wide_rows_[b] + 2, b, int(rng_.range(0, 15)));
    fh_step_ = kFhRead;
  }
  r.port = id / 64;
  r.tag = id % 64;
  r.buf = slot;
  r.profile = int(rng_.range(0, 7));
  r.new_profile = int(rng_.range(0, 7));
  if (reports_buffer(r.kind)) buf_queue_.push({t + rng_.range(0, cfg_.data_delay_max), slot});
  if (r.kind != kRawRd && r.kind != kRawWr) pin(t, r);
  if (cfg_.pattern == Pattern::kMigrateBatch) batch_left_--;
  return true;
}

uint32_t Bench::line_addr(int line) const { return make_addr(16300 + line, (line * 7 + 3) % kBanks, line % 16); }

// Pin a check-column line at the lookup, and queue its fill when the cache does not hold it
void Bench::pin(int64_t t, Request& r) {
  if (cfg_.pattern == Pattern::kFillFull) {
    r.line = ff_line_;
  } else if (cfg_.pattern == Pattern::kFillHits) {
    r.line = r.source == kSrcHost && (fh_step_ == kFhPartial || fh_step_ == kFhRead) ? 0 : -1;
  } else if (cfg_.pin_rate > 0 && rng_.chance(cfg_.pin_rate)) {
    r.line = int(rng_.range(0, cfg_.ccol_lines - 1));
  }
  if (r.line < 0) return;
  r.pinned = true;
  r.ccol = (1u << 10) | (uint32_t(r.line) << 4) | (uint32_t(rng_.range(0, 3)) << 2) | uint32_t(rng_.range(1, 3));
  CcolLine& l = lines_[r.line];
  l.pins++;
  fig_.pinned++;
  if (l.state != CcolLine::kAbsent) return;
  l.state = CcolLine::kFilling;
  Request fill;
  fill.source = kSrcCb;
  fill.created = t;
  fill.kind = kCbFill;
  fill.addr = line_addr(r.line);
  fill.line = r.line;
  fill.buf = int(rng_.range(0, kMergeSlots - 1));
  fill.profile = 7;
  fill.new_profile = 7;
  cb_fifo_.push_back(fill);
}

// Apply released pins, evict idle lines and drive the flags of this cycle
void Bench::update_lines(int64_t t) {
  for (auto it = release_due_.begin(); it != release_due_.end();) {
    if (it->first <= t) {
      lines_[it->second].pins--;
      it = release_due_.erase(it);
    } else {
      ++it;
    }
  }
  uint64_t read_ok = 0, write_ok = 0;
  for (int n = 0; n < kCcolLines; n++) {
    CcolLine& l = lines_[n];
    if (l.state == CcolLine::kPresent && l.pins == 0 && cfg_.evict_rate > 0 && rng_.chance(cfg_.evict_rate)) {
      fig_.evictions++;
      if (l.dirty) {
        Request wb;
        wb.source = kSrcCb;
        wb.created = t;
        wb.kind = kCbWb;
        wb.addr = line_addr(n);
        wb.line = n;
        wb.buf = int(rng_.range(0, kMergeSlots - 1));
        wb.profile = 7;
        wb.new_profile = 7;
        cb_fifo_.push_back(wb);
      }
      l = CcolLine{};
    }
    if (t >= l.read_ok_from) read_ok |= one(n);
    if (t >= l.write_ok_from) write_ok |= one(n);
  }
  rec_[t].read_ok = read_ok;
  rec_[t].write_ok = write_ok;
}

// Tell whether the flag that an entry's next column needs was high in every cycle of a window
bool Bench::ok_run(const Entry& e, Need n, int64_t from, int64_t to) const {
  if (!e.req.pinned || (n != Need::kRead && n != Need::kWrite)) return true;
  for (int64_t c = std::max<int64_t>(from, 0); c <= to; c++) {
    const uint64_t flags = n == Need::kRead ? rec_[c].read_ok : rec_[c].write_ok;
    if (!bit(flags, e.req.line)) return false;
  }
  return true;
}

// Hold the wait of a lookup from a random cycle in which a writeback is queued until that writeback issues
void Bench::plan_wb_wait(int64_t t) {
  if (wb_wait_ && entries_[wb_wait_seq_].complete) wb_wait_ = false;
  if (!wb_wait_ && cfg_.wb_wait_rate > 0 && rng_.chance(cfg_.wb_wait_rate)) {
    for (int64_t s : live_) {
      if (entries_[s].req.kind != kCbWb) continue;
      wb_wait_ = true;
      wb_wait_seq_ = s;
      fig_.wb_waits++;
      break;
    }
  }
  if (wb_wait_) fig_.wb_wait_cycles++;
  rec_[t].wb_wait = wb_wait_;
}

void Bench::plan_sources(int64_t t) {
  // Start directed episodes
  plan_episode(t);
  if (cfg_.pattern == Pattern::kDr2 && dr2_left_ == 0 && dr2_set_.empty()) {
    bool all_free = true;
    for (int s = 0; s < kWdsSlots; s++) all_free = all_free && !slot_busy_[s];
    if (all_free) {
      dr2_left_ = kHostWriteSlots;
      dr2_count_ = 0;
      dr2_last_enq_ = -1;
      dr2_bank_ = int(rng_.range(0, kBanks - 1));
    }
  }
  if (cfg_.pattern == Pattern::kDr3 && dr3_step_ == 0 && t >= dr3_next_) {
    const int b = int(rng_.range(0, kBanks - 1));
    dr3_line_ = make_addr(int(rng_.range(0, 16383)), b, int(rng_.range(0, 15)));
    dr3_step_ = 1;
    dr3_next_ = t + 700;
  }

  // Start an episode with line 0 out of the cache: a read alone, a read once a partial write has made the line
  // dirty and it was evicted, so that the fill waits behind the writeback, or a read behind a maintenance read
  // of the fill's bank
  if (cfg_.pattern == Pattern::kFillHits) {
    const CcolLine& l = lines_[0];
    if (fh_step_ == kFhIdle && t >= fh_next_ && l.state == CcolLine::kAbsent && l.pins == 0 &&
        !src_[kSrcHost].valid && !src_[kSrcMaint].valid) {
      const int type = fh_episodes_ % 4;
      fh_step_ = type == 2 ? kFhPartial : type == 3 ? kFhMaint : kFhRead;
      fh_next_ = t + 1000;
    }
    if (fh_step_ == kFhEvict && l.state == CcolLine::kAbsent && l.pins == 0) fh_step_ = kFhRead;
  }

  if (cfg_.pattern == Pattern::kMigrateBatch && batch_left_ == 0 && batch_set_.empty() && t >= batch_next_) {
    batch_left_ = kBatchSize;
    batch_all_write_ = -1;
    batch_plain_reads_ = 0;
  }

  if (!src_[kSrcHost].valid && rng_.chance(cfg_.host_rate)) src_[kSrcHost].valid = make_host(t, src_[kSrcHost].req);
  if (!src_[kSrcCb].valid && rng_.chance(cfg_.cb_rate)) src_[kSrcCb].valid = make_cb(t, src_[kSrcCb].req);
  if (!src_[kSrcMaint].valid && rng_.chance(cfg_.maint_rate))
    src_[kSrcMaint].valid = make_maint(t, src_[kSrcMaint].req);
}

int Bench::episode_count() const {
  if (cfg_.pattern == Pattern::kPartialChain) return int(std::size(kChainEpisodes));
  if (cfg_.pattern == Pattern::kForwardChain) return int(std::size(kForwardEpisodes));
  return 0;
}

bool Bench::episodes_finished() const { return episode_count() > 0 && episode_ == episode_count(); }

// Stop the stream of an episode at its end, close it once the queue has drained and start the next one
void Bench::plan_episode(int64_t t) {
  if (episode_count() == 0) return;
  if (episode_phase_ == 1 && t >= episode_stop_) {
    episode_phase_ = 2;
    std::printf("  %s: episode %d: stream stopped in cycle %lld, the read of %s %s\n", cfg_.name.c_str(), episode_,
                (long long)t, line_text(victim_addr_).c_str(),
                victim_rd_ >= 0 ? text("issued in cycle %lld", (long long)victim_rd_).c_str() : "still waits");
    std::fflush(stdout);
  }
  if (episode_phase_ == 2 && victim_rd_ >= 0 && live_.empty() && !src_[kSrcHost].valid) {
    finish_episode(t);
    episode_phase_ = 0;
    episode_++;
  }
  if (episode_phase_ == 0 && !episodes_finished() && live_.empty() && !src_[kSrcHost].valid) start_episode(t);
}

void Bench::start_episode(int64_t t) {
  episode_phase_ = 1;
  episode_start_ = t;
  episode_step_ = 0;
  victim_sent_ = false;
  victim_seq_ = -1;
  victim_rd_ = -1;
  victim_reported_ = false;
  if (cfg_.pattern == Pattern::kPartialChain) {
    const ChainEpisode& ep = kChainEpisodes[episode_];
    episode_stop_ = t + ep.stream;
    next_request_ = t;

    // Choose a bank for the read and other banks for the lines
    const int victim_bank = int(rng_.range(0, kBanks - 1));
    std::vector<int> banks;
    while (int(banks.size()) < ep.banks) {
      const int b = int(rng_.range(0, kBanks - 1));
      if (b != victim_bank && std::find(banks.begin(), banks.end(), b) == banks.end()) banks.push_back(b);
    }
    std::vector<int> rows;
    for (int k = 0; k < ep.banks; k++) rows.push_back(int(rng_.range(0, 16000)));
    chain_lines_.clear();
    for (int i = 0; i < ep.lines; i++) {
      const int k = i % ep.banks, n = i / ep.banks;
      const uint32_t addr = ep.own_rows ? make_addr(rows[k] + n, banks[k], i % 16) : make_addr(rows[k], banks[k], n % 16);
      chain_lines_.push_back(addr);
    }
    chain_banks_ = ep.banks;
    victim_addr_ = make_addr(int(rng_.range(0, 16383)), victim_bank, int(rng_.range(0, 15)));
    std::printf("  %s: episode %d from cycle %lld: a full and a partial write every %d cycles to %d lines on %d banks "
                "in turn (%s) for %lld cycles, and a read of %s behind the first pair\n",
                cfg_.name.c_str(), episode_, (long long)t, ep.period, ep.lines, ep.banks,
                ep.own_rows ? "a row for each line" : "one row for each bank", (long long)ep.stream,
                line_text(victim_addr_).c_str());
  } else {
    const ForwardEpisode& ep = kForwardEpisodes[episode_];
    episode_stop_ = t + ep.stream;

    // Use bank 5 row 100 first, then a random bank
    const int bank = episode_ == 0 ? 5 : int(rng_.range(0, kBanks - 1));
    const int row = episode_ == 0 ? 100 : int(rng_.range(0, 16000));
    fwd_line_ = make_addr(row, bank, 3);
    fwd_early_addr_ = make_addr(row + 100, bank, 3);
    victim_addr_ = make_addr(row + 200, bank, 9);
    fwd_early_sent_ = false;
    next_request_ = t + kForwardEarlyAt;
    fwd_write_seq_ = -1;
    fwd_reads_.clear();
    std::printf("  %s: episode %d from cycle %lld: a full write of %s, reads of that line every %d cycles for %lld "
                "cycles, and a read of %s after %lld cycles\n",
                cfg_.name.c_str(), episode_, (long long)t, line_text(fwd_line_).c_str(), ep.interval,
                (long long)ep.stream, line_text(victim_addr_).c_str(), (long long)ep.victim_at);
  }
  std::fflush(stdout);
}

// Check that every read of the forwarding line returned the write's data, and count how it was answered
void Bench::finish_episode(int64_t t) {
  episodes_done_++;
  if (cfg_.pattern != Pattern::kForwardChain) return;
  expect(kOrder, fwd_write_seq_ >= 0 && !fwd_reads_.empty(), t, [&] {
    return text("expected a full write of %s and reads of it in episode %d, seen %s write and %zu reads",
                line_text(fwd_line_).c_str(), episode_, fwd_write_seq_ >= 0 ? "its" : "no", fwd_reads_.size());
  });
  if (fwd_write_seq_ < 0) return;
  const int64_t version = entries_[fwd_write_seq_].new_version;
  int64_t forwarded = 0, from_dram = 0, matched = 0;
  for (int64_t s : fwd_reads_) {
    const Entry& e = entries_[s];
    if (e.reads_issued == 0) forwarded++;
    else from_dram++;
    const bool ok = e.complete && e.expect_version == version && e.observed == version;
    if (ok) matched++;
    expect(kOrder, ok, t, [&] {
      return text("expected host read seq %lld of %s to return version %lld of write seq %lld, seen version %lld%s",
                  (long long)s, line_text(e.req.addr).c_str(), (long long)version, (long long)fwd_write_seq_,
                  (long long)e.observed, e.complete ? "" : " and the read still queued");
    });
  }
  std::printf("  %s: episode %d: %zu reads of %s, %lld forwarded and %lld read from DRAM, %lld of them returned "
              "version %lld of the write\n",
              cfg_.name.c_str(), episode_, fwd_reads_.size(), line_text(fwd_line_).c_str(), (long long)forwarded,
              (long long)from_dram, (long long)matched, (long long)version);
  std::fflush(stdout);
}

std::string Bench::episode_text() const {
  if (cfg_.pattern == Pattern::kPartialChain)
    return text("partial writes of %zu lines on %d banks", chain_lines_.size(), chain_banks_);
  return text("reads of %s every %d cycles", line_text(fwd_line_).c_str(), kForwardEpisodes[episode_].interval);
}

// Bound the victim's RD by the age cap and one urgent head's worst case for each entry ahead and its own
void Bench::victim_read(int64_t t, const Entry& e) {
  victim_rd_ = t;
  const int64_t wait = t - e.enq;
  const std::string when = episode_phase_ == 1 ? std::string("while the stream ran")
                                               : text("%lld cycles after the stream stopped", (long long)(t - episode_stop_));
  std::printf("  %s: episode %d: the read of %s (seq %lld, %d entries ahead) issued RD %lld cycles after its entry, "
              "%s its bound of %lld, %s\n",
              cfg_.name.c_str(), episode_, line_text(e.req.addr).c_str(), (long long)e.seq, e.older_at_enq,
              (long long)wait, wait <= victim_bound_ ? "within" : "past", (long long)victim_bound_, when.c_str());
  std::fflush(stdout);
  if (wait <= victim_bound_) {
    pass(kBound);
  } else if (!victim_reported_) {
    victim_reported_ = true;
    fail(kBound, t,
         text("expected the RD of host read seq %lld (%s) within %lld cycles of its entry, seen it after %lld cycles "
              "behind %s",
              (long long)e.seq, line_text(e.req.addr).c_str(), (long long)victim_bound_, (long long)wait,
              episode_text().c_str()));
  }
}

void Bench::check_victim(int64_t t) {
  if (victim_seq_ < 0 || victim_rd_ >= 0 || victim_reported_) return;
  const Entry& e = entries_[victim_seq_];
  if (t - e.enq <= victim_bound_) return;
  victim_reported_ = true;
  fail(kBound, t,
       text("expected the RD of host read seq %lld (%s, %d entries ahead at its entry) within age_cap %d + %lld x %d + "
            "%lld = %lld cycles, seen it pending while %s %s",
            (long long)e.seq, line_text(e.req.addr).c_str(), e.older_at_enq, cfg_.age_cap, (long long)kHeadBound,
            e.older_at_enq + 1, (long long)kHeadMargin, (long long)victim_bound_, episode_text().c_str(),
            episode_phase_ == 1 ? "go on" : "drain"));
}

// Present the fills and writebacks of the lines ahead of other check-column requests, also while the
// queue drains, and hold a fill back until the host entries are full when the pattern asks for it
void Bench::present_lines(int64_t t, bool traffic) {
  if (cfg_.pattern == Pattern::kFillFull) {
    if (ff_line_ < 0 || (ff_taken_ >= 0 && t >= ff_taken_ + 400)) {
      const int next = (ff_line_ + 1) % kCcolLines;
      if (lines_[next].state == CcolLine::kAbsent) {
        ff_line_ = next;
        ff_hold_ = true;
        ff_released_ = -1;
        ff_taken_ = -1;
      }
    }
    if (ff_hold_ && !traffic) ff_hold_ = false;
    const int lent = std::max(0, live_count_[kSrcCb] - kCbSlots);
    if (ff_hold_ && live_count_[kSrcHost] + lent == kHostSlots && !cb_fifo_.empty()) {
      ff_hold_ = false;
      ff_released_ = t;
    }
  }
  if (!src_[kSrcCb].valid && !cb_fifo_.empty() && !ff_hold_) {
    const int id = alloc_id();
    if (id >= 0) {
      src_[kSrcCb].req = cb_fifo_.front();
      src_[kSrcCb].req.port = id / 64;
      src_[kSrcCb].req.tag = id % 64;
      src_[kSrcCb].valid = true;
      cb_fifo_.pop_front();
    }
  }
}

void Bench::plan_pulses(int64_t t, bool traffic) {
  if (traffic && cfg_.hold_rate > 0 && t >= hold_until_ && rng_.chance(cfg_.hold_rate))
    hold_until_ = t + rng_.range(1, 40);
  if (traffic && cfg_.block_rate > 0 && rng_.chance(cfg_.block_rate))
    block_pulses_.push_back({int(rng_.range(0, kBanks - 1)), t + rng_.range(4, 60)});
  block_pulses_.erase(std::remove_if(block_pulses_.begin(), block_pulses_.end(),
                                     [t](const std::pair<int, int64_t>& p) { return p.second <= t; }),
                      block_pulses_.end());
  block_ = 0;
  for (const auto& p : block_pulses_) block_ |= one(p.first);
}

AuxRequest Bench::plan_aux(int64_t t, const Outputs& o, bool traffic) {
  // Queue refresh and power work
  if (cfg_.refresh && t >= next_refpb_) {
    AuxJob job;
    job.type = AuxJob::kRefpb;
    job.id = next_job_id_++;
    job.bank = refpb_bank_;
    jobs_.push_back(job);
    refpb_bank_ = (refpb_bank_ + 1) % kBanks;
    next_refpb_ = t + cfg_.refpb_interval;
  }
  if (cfg_.refab_interval > 0 && t >= next_refab_) {
    AuxJob job;
    job.type = AuxJob::kRefab;
    job.id = next_job_id_++;
    jobs_.push_back(job);
    next_refab_ = t + cfg_.refab_interval;
  }
  if (traffic && cfg_.power_rate > 0 && rng_.chance(cfg_.power_rate)) {
    bool queued = false;
    for (const auto& j : jobs_) queued = queued || j.type == AuxJob::kPowerDown || j.type == AuxJob::kSelfRefresh;
    if (!queued) {
      AuxJob job;
      job.type = rng_.chance(0.5) ? AuxJob::kPowerDown : AuxJob::kSelfRefresh;
      job.id = next_job_id_++;
      job.hold_len = int(job.type == AuxJob::kPowerDown ? rng_.range(6, 40) : rng_.range(12, 60));
      jobs_.push_back(job);
    }
  }

  power_hold_ = false;
  AuxRequest req;
  const bool any_out = o.row_cmd != kRowNop || o.col_cmd != kColNop;
  auto touches = [&](int b) {
    return (o.row_cmd != kRowNop && o.row_bank == b) || (o.col_cmd != kColNop && o.col_bank == b);
  };

  if (!jobs_.empty() && jobs_.front().type != AuxJob::kRefpb) {
    // Run all-bank work alone with every bank blocked
    AuxJob& j = jobs_.front();
    if (j.state < 0) {
      j.state = 0;
      j.since = t;
    }
    block_ = ~uint64_t{0};
    if (j.state == 0 && t - j.since >= 3) j.state = 1;
    if (j.state == 2 && o.open == 0) j.state = 1;
    if (j.state == 1 && !any_out) {
      if (o.open != 0) {
        if (o.prea_ok) req = {true, kRowPrea, 0, j.id};
      } else if (j.type == AuxJob::kRefab && o.refab_ok) {
        req = {true, kRowRefab, 0, j.id};
      } else if (j.type == AuxJob::kPowerDown && o.pde_ok) {
        req = {true, kRowPde, 0, j.id};
      } else if (j.type == AuxJob::kSelfRefresh && o.sre_ok) {
        req = {true, kRowSre, 0, j.id};
      }
    }
    if (j.state == 3) {
      power_hold_ = true;
      if (t - j.since >= j.hold_len) {
        j.state = 4;
        power_hold_ = false;
      }
    }
    if (j.state == 4) {
      if (j.type == AuxJob::kPowerDown && o.pdx_ok) req = {true, kRowPdx, 0, j.id};
      if (j.type == AuxJob::kSelfRefresh && o.srx_ok) req = {true, kRowSrx, 0, j.id};
    }
    if (j.state == 5 && t - j.since >= 3) jobs_.pop_front();
  } else {
    // Run the leading per-bank refreshes side by side and give the slot to the first with a command
    int active = 0;
    for (AuxJob& j : jobs_) {
      if (j.type != AuxJob::kRefpb || active == kRefreshJobs) break;
      active++;
      if (j.state < 0) {
        j.state = 0;
        j.since = t;
      }
      block_ |= one(j.bank);
      if (j.state == 0 && t - j.since >= 3) j.state = 1;
      if (j.state == 2 && !bit(o.open, j.bank)) j.state = 1;
      if (j.state != 1 || req.valid || touches(j.bank)) continue;
      if (bit(o.open, j.bank)) {
        if (bit(o.pre_ok, j.bank)) req = {true, kRowPre, j.bank, j.id};
      } else if (bit(o.refpb_ok, j.bank)) {
        req = {true, kRowRefpb, j.bank, j.id};
      }
    }
  }

  // Send a bare precharge to exercise the same-cycle column mask
  if (!req.valid && traffic && cfg_.bare_pre_rate > 0 && rng_.chance(cfg_.bare_pre_rate)) {
    for (int attempt = 0; attempt < 8; attempt++) {
      const int b = int(rng_.range(0, kBanks - 1));
      if (bit(o.open, b) && bit(o.pre_ok, b) && !touches(b) && !bit(block_, b)) {
        req = {true, kRowPre, b, -1};
        break;
      }
    }
  }
  hold_ = t < hold_until_ || power_hold_;
  return req;
}

void Bench::aux_accepted(int64_t t, const AuxRequest& req) {
  auto it = std::find_if(jobs_.begin(), jobs_.end(), [&](const AuxJob& j) { return j.id == req.job; });
  if (req.job < 0 || it == jobs_.end()) return;
  switch (req.cmd) {
    case kRowPre:
    case kRowPrea:
      it->state = 2;
      break;
    case kRowRefpb:
    case kRowRefab:
      jobs_.erase(it);
      break;
    case kRowPde:
    case kRowSre:
      it->state = 3;
      it->since = t + 1;
      break;
    case kRowPdx:
    case kRowSrx:
      it->state = 5;
      it->since = t + 1;
      break;
    default:
      break;
  }
}

// The scheduler answers a request one cycle after it, and only while its stage was empty
void Bench::take_aux_answer(int64_t t, const Outputs& o) {
  const bool stage_busy = aux_staged_.valid;
  if (o.aux_ready) {
    expect(kMasking, aux_sent_.valid && !stage_busy, t, [&] {
      return text("expected aux_ready_o only for a request made while the stage was empty, seen it %s",
                  aux_sent_.valid ? "with the stage holding a command" : "without a request");
    });
    if (aux_sent_.valid && !stage_busy) {
      aux_staged_ = aux_sent_;
      aux_staged_at_ = t - 1;
      aux_stage_wait_ = 0;
      aux_accepted(t, aux_sent_);
    }
    aux_wait_ = 0;
    return;
  }
  aux_wait_ = (aux_sent_.valid && !stage_busy) ? aux_wait_ + 1 : 0;
  fig_.max_aux_wait = std::max(fig_.max_aux_wait, aux_wait_);
  if (aux_wait_ == kAuxWaitLimit) {
    fail(kMasking, t,
         text("expected aux %s b%d to be taken within %d cycles of an empty stage, seen aux_ready_o low",
              row_name(aux_sent_.cmd), aux_sent_.bank, kAuxWaitLimit));
  }
}

// Expect a taken aux command in the row slot once the scheduler is not held. A staged PRE whose bank the
// scheduler's own commands have closed is retired without issuing, in the first unheld cycle in which it
// clashes with neither output register.
void Bench::check_stage(int64_t t, const Outputs& o) {
  if (!aux_staged_.valid || t < aux_staged_at_ + 1) return;
  const int b = aux_staged_.bank;
  const bool clash = (o.row_cmd != kRowNop && o.row_cmd != kRowAct && o.row_cmd != kRowPre && o.row_cmd != kRowRefpb) ||
                     ((o.row_cmd == kRowAct || o.row_cmd == kRowRefpb) && (o.row_bank >> 4) == (b >> 4)) ||
                     (o.row_cmd != kRowNop && o.row_bank == b) || (o.col_cmd != kColNop && o.col_bank == b);
  if (aux_staged_.cmd == kRowPre && !bit(o.open, b) && !rec_[t].hold && !clash) {
    fig_.aux_retired++;
    aux_staged_.valid = false;
    return;
  }
  if (!rec_[t].hold) aux_stage_wait_++;
  fig_.max_stage_wait = std::max(fig_.max_stage_wait, aux_stage_wait_);
  if (aux_stage_wait_ == kStageLimit) {
    fail(kMasking, t,
         text("expected staged aux %s b%d (taken in cycle %lld) in the row slot within %d unheld cycles, seen none",
              row_name(aux_staged_.cmd), aux_staged_.bank, (long long)aux_staged_at_, kStageLimit));
  }
}

// DUT access

Outputs Bench::sample() {
  Outputs o;
  o.row_cmd = top_->row_cmd_o;
  o.row_bank = top_->row_bank_o;
  o.row_row = top_->row_row_o;
  o.col_cmd = top_->col_cmd_o;
  o.col_bank = top_->col_bank_o;
  o.col_col = top_->col_col_o;
  o.kind = top_->info_kind_o;
  o.entry = top_->info_entry_o;
  o.port = top_->info_port_o;
  o.tag = top_->info_tag_o;
  o.buf = top_->info_buf_o;
  o.profile = top_->info_profile_o;
  o.retry = top_->info_retry_o;
  o.poison = top_->info_poison_o;
  o.addr = top_->info_addr_o;
  o.host_free = top_->host_free_o;
  o.unpin_valid = top_->unpin_valid_o;
  o.unpin_line[0] = top_->unpin_line0_o;
  o.unpin_line[1] = top_->unpin_line1_o;
  o.ccol = top_->info_ccol_o;
  o.bank_pending = top_->bank_pending_o;
  o.empty = top_->empty_o;
  o.inflight = top_->inflight_o;
  o.open = top_->tim_open_o;
  o.act_ok = top_->tim_act_ok_o;
  o.pre_ok = top_->tim_pre_ok_o;
  o.rd_ok = top_->tim_rd_ok_o;
  o.wr_ok = top_->tim_wr_ok_o;
  o.refpb_ok = top_->tim_refpb_ok_o;
  o.prea_ok = top_->tim_prea_ok_o;
  o.refab_ok = top_->tim_refab_ok_o;
  o.pde_ok = top_->tim_pde_ok_o;
  o.pdx_ok = top_->tim_pdx_ok_o;
  o.sre_ok = top_->tim_sre_ok_o;
  o.srx_ok = top_->tim_srx_ok_o;
  o.aux_ready = top_->aux_ready_o;
  return o;
}

void Bench::sample_ready(Outputs& o) {
  o.ready[kSrcCb] = top_->cb_ready_o;
  o.ready[kSrcHost] = top_->host_ready_o;
  o.ready[kSrcMaint] = top_->maint_ready_o;
  o.aux_ready = top_->aux_ready_o;
}

void Bench::drive(const AuxRequest& aux) {
  top_->age_cap_i = cfg_.age_cap;
  top_->maint_age_cap_i = cfg_.maint_age_cap;
  top_->wr_high_i = cfg_.wr_high;
  top_->wr_low_i = cfg_.wr_low;

  const Request& h = src_[kSrcHost].req;
  top_->host_valid_i = src_[kSrcHost].valid;
  top_->host_kind_i = h.kind;
  top_->host_addr_i = h.addr;
  top_->host_port_i = h.port;
  top_->host_tag_i = h.tag;
  top_->host_buf_i = h.buf;
  top_->host_profile_i = h.profile;
  top_->host_new_profile_i = h.new_profile;
  top_->host_ccol_i = h.ccol;

  const Request& c = src_[kSrcCb].req;
  top_->cb_valid_i = src_[kSrcCb].valid;
  top_->cb_kind_i = c.kind;
  top_->cb_addr_i = c.addr;
  top_->cb_port_i = c.port;
  top_->cb_tag_i = c.tag;
  top_->cb_buf_i = c.buf;
  top_->cb_profile_i = c.profile;
  top_->cb_new_profile_i = c.new_profile;

  const Request& m = src_[kSrcMaint].req;
  top_->maint_valid_i = src_[kSrcMaint].valid;
  top_->maint_kind_i = m.kind;
  top_->maint_addr_i = m.addr;
  top_->maint_port_i = m.port;
  top_->maint_tag_i = m.tag;
  top_->maint_buf_i = m.buf;
  top_->maint_profile_i = m.profile;
  top_->maint_new_profile_i = m.new_profile;
  top_->maint_ccol_i = m.ccol;

  top_->buf_ready_valid_i = drive_buf_;
  top_->buf_ready_idx_i = drive_buf_ ? drive_buf_idx_ : 0;
  top_->rd_done_valid_i = drive_rd_;
  top_->rd_done_entry_i = drive_rd_ ? drive_rd_item_.index : 0;
  top_->rd_done_ue_i = drive_rd_ && drive_rd_item_.ue;
  top_->rd_done_ce_i = drive_rd_ && drive_rd_item_.ce;
  top_->rd_done_held_i = drive_rd_ && drive_rd_item_.held;
  top_->pool_free_i = drive_pool_;
  top_->ccol_read_ok_i = size_t(now_) < rec_.size() ? rec_[now_].read_ok : 0;
  top_->ccol_write_ok_i = size_t(now_) < rec_.size() ? rec_[now_].write_ok : 0;
  top_->cb_wb_wait_i = wb_wait_;

  top_->aux_valid_i = aux.valid;
  top_->aux_cmd_i = aux.valid ? aux.cmd : 0;
  top_->aux_bank_i = aux.bank;
  top_->aux_row_i = 0;
  top_->block_bank_i = block_;
  top_->hold_i = hold_;
}

// Perturb every input but clock and reset, and expect the ready outputs to hold
void Bench::probe_ready(int64_t t, const Outputs& o) {
  const auto saved_host = top_->host_valid_i, saved_cb = top_->cb_valid_i, saved_maint = top_->maint_valid_i;
  const auto saved_host_kind = top_->host_kind_i, saved_cb_kind = top_->cb_kind_i;
  const auto saved_maint_kind = top_->maint_kind_i;
  const auto saved_host_addr = top_->host_addr_i, saved_cb_addr = top_->cb_addr_i;
  const auto saved_maint_addr = top_->maint_addr_i;
  const auto saved_buf = top_->buf_ready_valid_i, saved_buf_idx = top_->buf_ready_idx_i;
  const auto saved_pool = top_->pool_free_i, saved_hold = top_->hold_i;
  const auto saved_block = top_->block_bank_i;
  const auto saved_aux = top_->aux_valid_i;
  const auto saved_read_ok = top_->ccol_read_ok_i, saved_write_ok = top_->ccol_write_ok_i;
  top_->ccol_read_ok_i = ~saved_read_ok;
  top_->ccol_write_ok_i = ~saved_write_ok;

  top_->host_valid_i = !saved_host;
  top_->cb_valid_i = !saved_cb;
  top_->maint_valid_i = !saved_maint;
  top_->host_kind_i = int(rng_.range(0, 2));
  top_->cb_kind_i = int(rng_.range(3, 4));
  top_->maint_kind_i = int(rng_.range(5, 10));
  top_->host_addr_i = uint32_t(rng_.next()) & 0xffffff;
  top_->cb_addr_i = uint32_t(rng_.next()) & 0xffffff;
  top_->maint_addr_i = uint32_t(rng_.next()) & 0xffffff;
  top_->buf_ready_valid_i = !saved_buf;
  top_->buf_ready_idx_i = int(rng_.range(0, kMergeSlots - 1));
  top_->pool_free_i = saved_pool;
  top_->hold_i = !saved_hold;
  top_->block_bank_i = ~saved_block;
  top_->aux_valid_i = saved_aux;
  top_->eval();
  const bool host = top_->host_ready_o, cb = top_->cb_ready_o, maint = top_->maint_ready_o;

  top_->host_valid_i = saved_host;
  top_->cb_valid_i = saved_cb;
  top_->maint_valid_i = saved_maint;
  top_->host_kind_i = saved_host_kind;
  top_->cb_kind_i = saved_cb_kind;
  top_->maint_kind_i = saved_maint_kind;
  top_->host_addr_i = saved_host_addr;
  top_->cb_addr_i = saved_cb_addr;
  top_->maint_addr_i = saved_maint_addr;
  top_->buf_ready_valid_i = saved_buf;
  top_->buf_ready_idx_i = saved_buf_idx;
  top_->pool_free_i = saved_pool;
  top_->hold_i = saved_hold;
  top_->block_bank_i = saved_block;
  top_->aux_valid_i = saved_aux;
  top_->ccol_read_ok_i = saved_read_ok;
  top_->ccol_write_ok_i = saved_write_ok;
  top_->eval();

  const bool same = host == o.ready[kSrcHost] && cb == o.ready[kSrcCb] && maint == o.ready[kSrcMaint];
  expect(kEnqueue, same, t, [&] {
    return text("expected host/cb/maint ready %d/%d/%d to hold when only the inputs change, seen %d/%d/%d",
                o.ready[kSrcHost], o.ready[kSrcCb], o.ready[kSrcMaint], host, cb, maint);
  });
}

void Bench::tick() {
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
}

// Queue model

// The strict form needs every older entry of the line complete, which holds under any reading of the hazard
// rules. The loose form needs only the youngest older entry complete, as the rules state it.
bool Bench::deps_done(const Entry& e, int64_t t, bool strict) const {
  if (!strict) {
    for (int64_t s : {e.target_near, e.target_far}) {
      if (s >= 0 && entries_[s].complete_cycle > t - 1) return false;
    }
    return true;
  }
  const auto it = line_entries_.find(e.req.addr);
  if (it == line_entries_.end()) return true;
  for (int64_t s : it->second) {
    if (s >= e.seq) break;
    if (entries_[s].complete_cycle > t - 1) return false;
  }
  return true;
}

int64_t Bench::pending_write_target(const Entry& e) const {
  if (e.forward == Forward::kNo || e.forward_from < 0) return -1;
  return entries_[e.forward_from].complete ? -1 : e.forward_from;
}

// Find the full write that a read behind this entry could be answered from, through reads that forward
int64_t Bench::forward_source(int64_t target) const {
  if (target < 0) return -1;
  const Entry& x = entries_[target];
  if (x.req.kind == kHostWr) return x.complete ? -1 : target;
  if (x.req.kind != kHostRd || x.forward == Forward::kNo || x.forward_from < 0) return -1;
  return entries_[x.forward_from].complete ? -1 : x.forward_from;
}

bool Bench::eligible(const Entry& e, Need n, int64_t t, bool strict) const {
  if (!ok_run(e, n, t - kOkLag, t)) return false;
  switch (n) {
    case Need::kRead:
      if (!deps_done(e, t, strict)) return false;
      if (e.req.kind == kHostRd && credit_ < 1) return false;
      return e.reads_issued == 0 || e.last_read_done <= t - 1;
    case Need::kWrite:
      if (!deps_done(e, t, strict)) return false;
      if (needs_buffer(e.req.kind) && e.data_ready > t - 1) return false;
      if (e.req.kind == kHostWr) {
        for (int64_t s : live_) {
          if (entries_[s].forward_from == e.seq && entries_[s].forward != Forward::kNo) return false;
        }
      }
      return !read_then_write(e.req.kind) || e.last_read_done <= t - 1;
    case Need::kForward: {
      const int64_t w = pending_write_target(e);
      return w >= 0 && entries_[w].data_ready <= t - 1 && credit_ >= 1;
    }
    default:
      return false;
  }
}

// Tell whether an entry could take a column command at cycle t, pool credit and direction aside
bool Bench::row_eligible(const Entry& e, int64_t t) const {
  const Need n = e.need();
  if (n != Need::kRead && n != Need::kWrite) return false;
  if (!deps_done(e, t, false)) return false;
  if (!ok_run(e, n, t - 1, t - 1)) return false;
  if (n == Need::kRead) return e.reads_issued == 0 || e.last_read_done <= t - 1;
  if (needs_buffer(e.req.kind) && e.data_ready > t - 1) return false;
  return !read_then_write(e.req.kind) || e.last_read_done <= t - 1;
}

// Tell whether a read, fill or read phase waits on this entry
bool Bench::waited_on(const Entry& w, int64_t t) const {
  if (w.req.kind == kCbWb && rec_[t].wb_wait) return true;
  // A forwarding read does not take the line over, so an entry queued behind it waits on the write
  const auto behind = [&](int64_t x) {
    return x == w.seq || (x >= 0 && entries_[x].forward != Forward::kNo && entries_[x].forward_from == w.seq);
  };
  for (int64_t s : live_) {
    const Entry& d = entries_[s];
    if (s <= w.seq || d.forward == Forward::kMust) continue;
    const bool reads = read_only(d.req.kind) ? d.reads_issued == 0 : read_then_write(d.req.kind) && d.reads_issued == 0;
    if (reads && (behind(d.target_near) || behind(d.target_far))) return true;
  }
  return false;
}

bool Bench::older_urgent_in_bank(const Entry& e, int64_t t) const {
  const CycleRecord& r = rec_[t];
  if (bit(r.stand_banks, e.bank()) && r.stand_first[e.bank()] < e.seq) return true;
  for (int64_t q : live_) {
    if (q >= e.seq) break;
    const Entry& older = entries_[q];
    if (older.bank() != e.bank()) continue;
    if (t - older.enq >= cfg_.age_cap - 8) return true;
    if (is_maint(older.req.kind) && older.need() == Need::kRead && t - older.enq >= cfg_.maint_age_cap - 8) return true;
  }
  return false;
}

// Tell whether a maintenance read has reached its cap, with slack for the registered paths
bool Bench::maint_urgent(const Entry& e, int64_t t) const {
  return is_maint(e.req.kind) && e.need() == Need::kRead && t - e.enq >= cfg_.maint_age_cap - 8;
}

// Tell whether the oldest entry, near or past the age cap, found the flag of its next column low lately
bool Bench::head_waits_on_flag(int64_t t) const {
  if (live_.empty()) return false;
  const Entry& o = entries_[live_.front()];
  const Need n = o.need();
  if (!o.req.pinned || (n != Need::kRead && n != Need::kWrite) || t - o.enq < cfg_.age_cap - kStandInLag) return false;
  for (int64_t c = std::max<int64_t>(t - kStandInLag, 0); c <= t; c++) {
    if (!ok_run(o, n, c, c)) return true;
  }
  return false;
}

// A fill or writeback can stand in for such an oldest entry, and so can any entry that one of them waits on
bool Bench::may_stand_in(const Entry& x) const {
  if (x.complete) return false;
  if (x.req.kind == kCbFill || x.req.kind == kCbWb) return true;
  const auto it = line_entries_.find(x.req.addr);
  if (it == line_entries_.end()) return false;
  for (int64_t s : it->second) {
    const Entry& y = entries_[s];
    if (s > x.seq && !y.complete && (y.req.kind == kCbFill || y.req.kind == kCbWb)) return true;
  }
  return false;
}

// Note the entries that may stand in, which hold back the younger entries of their bank and may force the turn
void Bench::plan_stand_in(int64_t t) {
  CycleRecord& r = rec_[t];
  if (!head_waits_on_flag(t)) return;
  fig_.head_flag_waits++;
  for (int64_t s : live_) {
    const Entry& x = entries_[s];
    if (!may_stand_in(x)) continue;
    const int b = x.bank();
    if (!bit(r.stand_banks, b)) r.stand_first[b] = s;
    r.stand_banks |= one(b);
    r.urgent = true;
    if (x.need() == Need::kWrite) r.urgent_write = true;
  }
}

void Bench::compute_runs(int64_t t, const Outputs& o) {
  CycleRecord& r = rec_[t];
  plan_stand_in(t);
  for (int64_t s : live_) {
    Entry& e = entries_[s];
    const Need n = e.need();
    const bool elig = eligible(e, n, t);
    bool ready = false;
    if (elig && (n == Need::kRead || n == Need::kWrite)) {
      const int b = e.bank();
      ready = bit(o.open, b) && timing_.bank_row(b) == e.row() && bit(n == Need::kRead ? o.rd_ok : o.wr_ok, b) &&
              !bit(block_, b) && !hold_;
    }
    e.ready_run_prev = e.ready_run;
    e.ready_run = ready ? e.ready_run + 1 : 0;
    if (e.req.pinned && (n == Need::kRead || n == Need::kWrite) && deps_done(e, t, true) && !ok_run(e, n, t, t))
      fig_.ok_waits++;
    if (is_host_write(e.req.kind) && n == Need::kWrite && elig) {
      r.issuable_writes++;
      r.write_ready = r.write_ready || ready;
    }
    const bool loose_write = n == Need::kWrite && eligible(e, n, t, false);
    const bool maint_aged = is_maint(e.req.kind) && t - e.enq >= cfg_.maint_age_cap - 8;
    if ((is_host_write(e.req.kind) || maint_aged) && loose_write) r.loose_writes++;
    if (loose_write && waited_on(e, t)) r.turn_possible = true;
    if (loose_write && maint_aged) r.maint_turn = true;
    if (t - e.enq >= cfg_.age_cap - 8) {
      r.urgent = true;
      if (n == Need::kWrite) r.urgent_write = true;
    }
    if (maint_urgent(e, t)) r.urgent = true;

    // Note how long an urgent maintenance read has been ready
    const bool murg = is_maint(e.req.kind) && n == Need::kRead && t - e.enq >= cfg_.maint_age_cap + 1 && elig;
    e.murg_since = murg ? (e.murg_since < 0 ? t : e.murg_since) : -1;
    if (ready && n == Need::kRead && !either_direction_read(e.req.kind) && !older_urgent_in_bank(e, t)) r.plain_ready = true;
  }

  if (r.issuable_writes >= cfg_.wr_high + 1 && r.write_ready && !r.urgent) fig_.drain_cycles++;

  // Count the cycles in which an urgent read waits beside a forced turn, holding the count while no write
  // forces the turn. Both sides are taken loosely and short gaps are bridged, so that the count is never
  // below the scheduler's own.
  bool urgent_read = false;
  for (int64_t s : live_) {
    const Entry& e = entries_[s];
    const bool aged = (s == live_.front() && t - e.enq >= cfg_.age_cap) ||
                      (is_maint(e.req.kind) && t - e.enq >= cfg_.maint_age_cap);
    urgent_read = urgent_read || (aged && e.need() == Need::kRead && !either_direction_read(e.req.kind) &&
                                  deps_done(e, t, false));
  }
  // Leave out the writes that an urgent head surely holds back
  bool forced = false;
  const int64_t head = live_.empty() ? -1 : live_.front();
  bool head_urgent = false;
  if (head >= 0) {
    const Entry& h = entries_[head];
    const Need n = h.need();
    head_urgent = t - h.enq >= cfg_.age_cap + 2 * kShareSlack && (n == Need::kRead || n == Need::kWrite) &&
                  ok_run(h, n, t - kOkLag, t);
  }
  for (int64_t s : live_) {
    const Entry& w = entries_[s];
    if (w.need() != Need::kWrite || !eligible(w, Need::kWrite, t, false)) continue;
    const bool held = head >= 0 && s != head && head_urgent && entries_[head].bank() == w.bank();
    const bool maint_aged = is_maint(w.req.kind) && t - w.enq >= cfg_.maint_age_cap;
    forced = forced || (!held && (waited_on(w, t) || maint_aged)) || (s == head && t - w.enq >= cfg_.age_cap);
  }
  r.urgent_read = urgent_read;
  r.share_wait = urgent_read && forced;
  bool recent_read = false, recent_wait = false;
  for (int64_t c = std::max<int64_t>(t - kShareSlack, 0); c <= t; c++) {
    recent_read = recent_read || rec_[c].urgent_read;
    recent_wait = recent_wait || rec_[c].share_wait;
  }
  share_run_ = recent_read ? share_run_ + recent_wait : 0;

  // Track the oldest entry once past the age cap
  urgent_seq_prev_ = urgent_seq_;
  urgent_since_prev_ = urgent_since_;
  if (live_.empty()) {
    urgent_seq_ = -1;
    urgent_since_ = -1;
  } else {
    const Entry& oldest = entries_[live_.front()];
    const Need n = oldest.need();
    const bool urgent = t - oldest.enq >= cfg_.age_cap && (n == Need::kRead || n == Need::kWrite) &&
                        eligible(oldest, n, t) && !stall_bank(t, oldest.bank());
    if (!urgent) {
      urgent_seq_ = -1;
      urgent_since_ = -1;
    } else if (urgent_seq_ != oldest.seq) {
      urgent_seq_ = oldest.seq;
      urgent_since_ = t;
    }
  }
}

Entry* Bench::match(int64_t t, const Outputs& o) {
  const int id = o.port * 64 + o.tag;
  const int64_t s = id_owner_[id];
  if (s < 0 || entries_[s].complete) {
    fail(kCompletion, t,
         text("expected %s (%s) for a queued entry, seen it for port %d tag %d (entry index %d), which has no queued "
              "entry%s",
              col_name(o.col_cmd), kind_name(o.kind), o.port, o.tag, o.entry,
              s >= 0 ? text(" (seq %lld completed at %lld)", (long long)s, (long long)entries_[s].complete_cycle).c_str()
                     : ""));
    return nullptr;
  }
  Entry& e = entries_[s];
  const int64_t owner = index_owner_[o.entry];
  expect(kCompletion, owner < 0 || owner == s, t, [&] {
    return text("expected entry index %d to hold seq %lld (%s %s), seen it named by seq %lld", o.entry,
                (long long)owner, kind_name(entries_[owner].req.kind), line_text(entries_[owner].req.addr).c_str(),
                (long long)s);
  });
  expect(kFields, e.dut_index < 0 || e.dut_index == o.entry, t, [&] {
    return text("expected entry index %d for seq %lld, seen %d", e.dut_index, (long long)s, o.entry);
  });
  if (e.dut_index < 0) {
    e.dut_index = o.entry;
    index_owner_[o.entry] = s;
  }
  return &e;
}

void Bench::process_outputs(int64_t t, const Outputs& o) {
  const CycleRecord& prev = rec_[t - 1];
  const bool col = o.col_cmd != kColNop;
  const bool fwd = !col && o.kind == kForward;
  // A taken command owns the row slot from the second cycle after its request
  const bool aux = aux_staged_.valid && t >= aux_staged_at_ + 2 && o.row_cmd != kRowNop;

  // Check hold, block and the aux slot. The scheduler registers hold_i, so a record's hold is the hold_i
  // of the cycle before it.
  if (prev.hold) {
    expect(kMasking, o.row_cmd == kRowNop && !col && !fwd, t, [&] {
      return text("expected nothing to issue two cycles after hold_i, seen row %s column %s%s", row_name(o.row_cmd),
                  col_name(o.col_cmd), fwd ? " and a forward" : "");
    });
  }
  if (aux) {
    const AuxRequest a = aux_staged_;
    const bool bank_cmd = a.cmd == kRowPre || a.cmd == kRowRefpb;
    expect(kMasking, o.row_cmd == a.cmd && (!bank_cmd || o.row_bank == a.bank), t, [&] {
      return text("expected only the staged aux %s b%d in the row slot, seen %s b%d", row_name(a.cmd), a.bank,
                  row_name(o.row_cmd), o.row_bank);
    });
    const bool masked = !col || (bank_cmd && o.col_bank != a.bank);
    expect(kMasking, masked, t, [&] {
      return text("expected no column command beside aux %s b%d, seen %s b%d", row_name(a.cmd), a.bank,
                  col_name(o.col_cmd), o.col_bank);
    });
    fig_.aux[a.cmd]++;
    if (a.cmd == kRowRefpb) refpb_at_[a.bank] = t;
    if (a.cmd == kRowRefab) refab_at_ = t;
    if (a.cmd == kRowSrx) srx_at_ = t;
    if (a.cmd == kRowPdx) pdx_at_ = t;
    rec_[t].aux_issued = a;
    aux_staged_.valid = false;
  } else if (o.row_cmd != kRowNop) {
    expect(kBankState, o.row_cmd == kRowAct || o.row_cmd == kRowPre, t, [&] {
      return text("expected only ACT or PRE from the scheduler without an aux handshake, seen %s", row_name(o.row_cmd));
    });
    if (o.row_cmd == kRowAct) {
      expect(kMasking, !bit(prev.block, o.row_bank), t,
             [&] { return text("expected no ACT to blocked bank %d, seen ACT r%d", o.row_bank, o.row_row); });
    }
  }
  if (col) {
    expect(kMasking, !bit(prev.block, o.col_bank), t,
           [&] { return text("expected no column command to blocked bank %d, seen %s", o.col_bank, col_name(o.col_cmd)); });
  }

  if (o.row_cmd != kRowNop) process_row(t, o, aux);
  if (o.col_cmd > kColWra) {
    fail(kFields, t, text("expected a defined column code, seen %d", o.col_cmd));
  } else if (col && o.kind == kForward) {
    fail(kFields, t, text("expected COL_NOP with REQ_FORWARD, seen %s", col_name(o.col_cmd)));
  } else if (col) {
    process_column(t, o);
  } else if (fwd) {
    process_forward(t, o);
  }
  timing_step(t, o, aux);

  // Catch an idle column slot while a read was ready
  bool qualifies = !col && !fwd && !aux && !prev.stall && !prev.hold;
  if (qualifies) {
    int64_t any = -1;
    for (int64_t s : live_) {
      const Entry& e = entries_[s];
      if (e.ready_run_prev < 1) continue;
      const Need n = e.need();
      const bool plain_ok = prev.loose_writes == 0 && !prev.urgent_write && !prev.turn_possible && !prev.maint_turn;
      const bool usable = n == Need::kRead && (either_direction_read(e.req.kind) || plain_ok) &&
                          !older_urgent_in_bank(e, t - 1);
      if (usable) {
        any = s;
        break;
      }
    }
    qualifies = any >= 0;
    if (qualifies) idle_seq_ = any;
  }
  idle_run_ = qualifies ? idle_run_ + 1 : 0;
  if (idle_run_ == kIdleLimit) {
    const Entry& e = entries_[idle_seq_];
    fail(kDirection, t,
         text("expected a column command within %d cycles while %s seq %lld (%s) was ready with %d issuable host "
              "writes, seen none",
              kIdleLimit, kind_name(e.req.kind), (long long)e.seq, line_text(e.req.addr).c_str(),
              prev.loose_writes));
  } else if (col) {
    pass(kDirection);
  }

  // Expect read mode back once no drain or forced turn applies
  const bool plain_issued = col && (o.col_cmd == kColRd || o.col_cmd == kColRda) && !either_direction_read(o.kind);
  const bool starving = prev.plain_ready && prev.loose_writes <= cfg_.wr_low && !prev.turn_possible &&
                        !prev.urgent_write && !prev.maint_turn && !prev.stall && !prev.hold && !plain_issued;
  starve_run_ = starving ? starve_run_ + 1 : 0;
  if (starve_run_ == kStarveLimit) {
    fail(kDirection, t,
         text("expected a plain read within %d cycles while one was ready, at most wr_low issuable host writes and no "
              "forced turn, seen none",
              kStarveLimit));
  } else if (plain_issued) {
    pass(kDirection);
  }
}

void Bench::process_row(int64_t t, const Outputs& o, bool aux) {
  // Count activations closed without a column command
  if (o.row_cmd == kRowAct) act_unused_ |= one(o.row_bank);
  if (o.row_cmd == kRowPre && !aux && bit(act_unused_, o.row_bank)) fig_.unused_acts++;
  if (o.row_cmd == kRowPre || o.row_cmd == kRowPrea) {
    act_unused_ &= o.row_cmd == kRowPrea ? 0 : ~one(o.row_bank);
  }
  if (aux) {
    if (o.row_cmd == kRowPde) powered_down_ = true;
    if (o.row_cmd == kRowSre) powered_down_ = true;
    if (o.row_cmd == kRowPdx || o.row_cmd == kRowSrx) powered_down_ = false;
    return;
  }
  const int b = o.row_bank;
  if (o.row_cmd == kRowAct) {
    // A row is opened only for an entry that could take the column, or for a request that found the queue empty
    bool wanted = false;
    for (int64_t s : live_) {
      const Entry& e = entries_[s];
      if (e.bank() != b || e.row() != o.row_row || e.forward == Forward::kMust) continue;
      wanted = wanted || e.enq >= t - 1 || row_eligible(e, t - 1) || row_eligible(e, t - 2) || row_eligible(e, t - 3);
    }
    for (int64_t s : recent_done_) {
      const Entry& e = entries_[s];
      wanted = wanted || (e.bank() == b && e.row() == o.row_row && e.complete_cycle >= t - 3);
    }
    expect(kBankState, wanted, t, [&] {
      return text("expected ACT b%d only for a row that a queued entry able to issue needs, seen ACT r%d", b,
                  o.row_row);
    });
  } else if (o.row_cmd == kRowPre) {
    const int open_row = timing_.bank_row(b);
    bool wanted = false;
    for (int64_t s : live_) {
      const Entry& e = entries_[s];
      wanted = wanted || (e.bank() == b && e.row() != open_row);
    }
    for (int64_t s : recent_done_) {
      const Entry& e = entries_[s];
      wanted = wanted || (e.bank() == b && e.row() != open_row && e.complete_cycle >= t - 3);
    }
    expect(kBankState, wanted, t, [&] {
      return text("expected PRE b%d only for a queued entry of another row, seen PRE with row %d open and none waiting",
                  b, open_row);
    });
  }
}

void Bench::process_column(int64_t t, const Outputs& o) {
  Entry* found = match(t, o);
  if (!found) return;
  Entry& e = *found;
  const bool read = o.col_cmd == kColRd || o.col_cmd == kColRda;
  act_unused_ &= ~one(o.col_bank);
  const int k = e.req.kind;
  fig_.columns++;
  if (t >= cfg_.measure_from && cfg_.measure_from >= 0 && t < kResetCycles + cfg_.cycles) fig_.window_columns++;

  // Compare the fields with the request
  const int profile = (k == kMigrate && !read) ? e.req.new_profile : e.req.profile;
  const bool fields = o.kind == k && o.addr == e.req.addr && o.col_bank == e.bank() && o.col_col == col_of(e.req.addr) &&
                      o.buf == e.req.buf && o.profile == profile;
  expect(kFields, fields, t, [&] {
    return text("expected %s seq %lld kind %s %s buf %d profile %d, seen kind %s info %s column b%d c%d buf %d "
                "profile %d",
                col_name(o.col_cmd), (long long)e.seq, kind_name(k), line_text(e.req.addr).c_str(), e.req.buf, profile,
                kind_name(o.kind), line_text(o.addr).c_str(), o.col_bank, o.col_col, o.buf, o.profile);
  });

  // Check that the entry's row is the open one
  expect(kBankState, timing_.bank_row(e.bank()) == e.row(), t, [&] {
    return text("expected %s seq %lld to row %d of bank %d, seen row %d open", col_name(o.col_cmd), (long long)e.seq,
                e.row(), e.bank(), timing_.bank_row(e.bank()));
  });

  Need n = e.need();
  if (read && n == Need::kForward) {
    fail(kOrder, t,
         text("expected a forward for host read seq %lld from full write seq %lld, seen %s", (long long)e.seq,
              (long long)e.forward_from, col_name(o.col_cmd)));
    e.forward = Forward::kNo;
    n = e.need();
  }
  if ((read && n != Need::kRead) || (!read && n != Need::kWrite)) {
    fail(kCompletion, t,
         text("expected no %s for seq %lld (%s %s, reads %d/%d%s), seen one", col_name(o.col_cmd), (long long)e.seq,
              kind_name(k), line_text(e.req.addr).c_str(), e.reads_done, e.reads_issued,
              e.write_issued ? ", written" : ""));
    return;
  }
  pass(kCompletion);

  // Check the line reference and the flag that the column needed when the scheduler sampled it
  expect(kCcol, o.ccol == e.req.ccol, t, [&] {
    return text("expected check-column reference %03x with %s of seq %lld, seen %03x", e.req.ccol, col_name(o.col_cmd),
                (long long)e.seq, o.ccol);
  });
  if (e.req.pinned) {
    const uint64_t flags = read ? rec_[t - kOkLag].read_ok : rec_[t - kOkLag].write_ok;
    expect(kCcol, bit(flags, e.req.line), t, [&] {
      return text("expected %s of seq %lld (%s) only after %s of line %d was high in cycle %lld, seen it low",
                  col_name(o.col_cmd), (long long)e.seq, kind_name(k), read ? "read_ok" : "write_ok", e.req.line,
                  (long long)(t - kOkLag));
    });
    if (read) fig_.pinned_reads++;
    else fig_.pinned_writes++;
    if (!read) lines_[e.req.line].dirty = true;
  }
  if (k == kCbFill && e.req.line >= 0) lines_[e.req.line].read_ok_from = t + 3;

  // Check that the older entry of the line is complete
  for (int64_t s : {e.target_near}) {
    if (s < 0) continue;
    const Entry& older = entries_[s];
    expect(kOrder, older.complete_cycle < t, t, [&] {
      return text("expected seq %lld (%s) to complete before seq %lld (%s) issues on %s, seen %s while it is pending",
                  (long long)s, kind_name(older.req.kind), (long long)e.seq, kind_name(k),
                  line_text(e.req.addr).c_str(), col_name(o.col_cmd));
    });
  }

  check_pick(t, e, o, read);

  if (read) {
    const auto it = dram_version_.find(e.req.addr);
    const int64_t observed = it == dram_version_.end() ? 0 : it->second;
    if (observed != e.expect_version) {
      int64_t pending = -1;
      for (int64_t s : line_entries_[e.req.addr]) {
        const Entry& older = entries_[s];
        if (s < e.seq && !older.complete && writes_at_all(older.req.kind)) pending = s;
      }
      fail(kOrder, t,
           text("expected %s seq %lld (%s %s) to read version %lld, seen version %lld%s", col_name(o.col_cmd),
                (long long)e.seq, kind_name(k), line_text(e.req.addr).c_str(), (long long)e.expect_version,
                (long long)observed,
                pending >= 0 ? text(" with older %s seq %lld still pending", kind_name(entries_[pending].req.kind),
                                    (long long)pending)
                                   .c_str()
                             : ""));
    } else {
      pass(kOrder);
    }
    e.observed = observed;

    if (!either_direction_read(k)) count_turn_reads(t);
    if (k == kHostRd) {
      expect(kCompletion, credit_ >= 1, t,
             [&] { return text("expected a pool credit for host read seq %lld, seen RD with %d credits", (long long)e.seq, credit_); });
      credit_--;
    }
    if (e.reads_issued == 0) {
      expect(kRetry, !o.retry, t,
             [&] { return text("expected retry 0 on the first read of seq %lld (%s), seen 1", (long long)e.seq, kind_name(k)); });
    } else if (k == kHostRd || k == kCbFill) {
      expect(kRetry, o.retry, t, [&] {
        return text("expected retry 1 on the second read of %s seq %lld, seen 0", kind_name(k), (long long)e.seq);
      });
      if (k == kHostRd) fig_.host_retries++;
      else fig_.fill_retries++;
    } else {
      pass(kRetry);
      fig_.repeats++;
    }
    if (e.seq == victim_seq_ && e.reads_issued == 0) victim_read(t, e);
    if (is_maint(k) && e.reads_issued == 0) {
      e.first_read = t;
      fig_.maint_reads++;
      fig_.max_maint_read = std::max(fig_.max_maint_read, e.read_wait);
    }
    if (cfg_.pattern == Pattern::kMigrateBatch && batch_all_write_ >= 0 && !either_direction_read(k)) {
      batch_plain_reads_ = share_run_ >= kTurnYield - kShareSlack ? 0 : batch_plain_reads_ + 1;
    }
    e.reads_issued++;
    e.last_read_issue = t;
    const bool line_fill = k == kCbFill && e.req.line >= 0 && e.reads_issued == 1;
    const bool ue = rng_.chance(line_fill ? cfg_.fill_ue : e.reads_issued == 1 ? cfg_.ue_first : cfg_.ue_second);
    const bool ce = rng_.chance(cfg_.ce);
    rd_queue_.push_back({t + kRdDoneDelay, e.seq, o.entry, ue, ce, false});
    inflight_++;
    return;
  }

  // Issue the write
  if (needs_buffer(k)) {
    expect(kOrder, e.data_ready < t, t, [&] {
      return text("expected buf_ready of slot %d before the WR of seq %lld (%s), seen WR with %s", e.req.buf,
                  (long long)e.seq, kind_name(k),
                  e.data_ready == INT64_MAX ? "no data yet" : text("data at %lld", (long long)e.data_ready).c_str());
    });
  }
  const bool poison = read_then_write(k) && e.ue_count >= 2;
  expect(kRetry, o.poison == poison, t, [&] {
    return text("expected poison %d on the WR of seq %lld (%s, %d uncorrectable reads), seen %d", poison,
                (long long)e.seq, kind_name(k), e.ue_count, o.poison);
  });
  if (poison) fig_.poisons++;
  // Excuse a WR picked in the read's handshake cycle or the cycle after, in which the read is compared. The
  // read then goes to DRAM.
  for (int64_t s : live_) {
    Entry& r = entries_[s];
    if (r.req.kind != kHostRd || r.forward == Forward::kNo || pending_write_target(r) != e.seq) continue;
    if (r.forward == Forward::kMust && r.enq < t - 2) {
      fail(kOrder, t,
           text("expected the forward to host read seq %lld (enqueued %lld) before the WR of seq %lld, seen the WR "
                "first",
                (long long)r.seq, (long long)r.enq, (long long)e.seq));
    }
    r.forward = Forward::kNo;
  }
  dram_version_[e.req.addr] = writes_new_data(k) ? e.new_version : e.observed;
  e.write_issued = true;
  if (is_host_write(k)) {
    slot_busy_[e.req.buf] = false;
    slot_free_at_[e.req.buf] = t + 1;
    slot_owner_[e.req.buf] = -1;
  }
  complete(e, t);
}

void Bench::process_forward(int64_t t, const Outputs& o) {
  const int id = o.port * 64 + o.tag;
  const int64_t s = id_owner_[id];
  if (s < 0 || entries_[s].complete) {
    fail(kCompletion, t,
         text("expected a forward only for a queued host read, seen one for port %d tag %d with none queued", o.port,
              o.tag));
    return;
  }
  Entry& r = entries_[s];
  fig_.forwards++;
  if (r.req.kind != kHostRd || r.forward == Forward::kNo || r.reads_issued > 0) {
    fail(kOrder, t,
         text("expected no forward for seq %lld (%s %s, older entry %lld %s), seen one", (long long)r.seq,
              kind_name(r.req.kind), line_text(r.req.addr).c_str(), (long long)r.target_near,
              r.target_near >= 0 ? kind_name(entries_[r.target_near].req.kind) : "none"));
    complete(r, t);
    return;
  }
  const int64_t w = pending_write_target(r);
  if (w < 0) {
    fail(kOrder, t,
         text("expected the forward to host read seq %lld before its full write seq %lld issued, seen it after",
              (long long)r.seq, (long long)r.forward_from));
    complete(r, t);
    return;
  }
  const Entry& write = entries_[w];
  expect(kCcol, o.ccol == r.req.ccol, t, [&] {
    return text("expected check-column reference %03x with the forward to seq %lld, seen %03x", r.req.ccol,
                (long long)r.seq, o.ccol);
  });
  expect(kFields, o.buf == write.req.buf && o.addr == r.req.addr, t, [&] {
    return text("expected forward of seq %lld from buf %d %s, seen buf %d %s", (long long)r.seq, write.req.buf,
                line_text(r.req.addr).c_str(), o.buf, line_text(o.addr).c_str());
  });
  expect(kOrder, write.data_ready < t, t, [&] {
    return text("expected buf_ready of slot %d before forwarding it to seq %lld, seen the forward first", write.req.buf,
                (long long)r.seq);
  });
  expect(kOrder, write.new_version == r.expect_version, t, [&] {
    return text("expected host read seq %lld to see version %lld, seen version %lld from write seq %lld",
                (long long)r.seq, (long long)r.expect_version, (long long)write.new_version, (long long)w);
  });
  expect(kCompletion, credit_ >= 1, t,
         [&] { return text("expected a pool credit for the forward to seq %lld, seen %d credits", (long long)r.seq, credit_); });
  credit_--;
  if (r.forward == Forward::kMay) fig_.chained_forwards++;
  r.observed = write.new_version;
  complete(r, t);
  pool_queue_.push(t + rng_.range(1, cfg_.pool_delay_max));
}

void Bench::check_pick(int64_t t, const Entry& e, const Outputs& o, bool read) {
  const int b = e.bank(), row = e.row();
  const bool ap = o.col_cmd == kColRda || o.col_cmd == kColWra;
  const bool plain_read = read && !either_direction_read(e.req.kind);

  // Check auto-precharge against the other hits to the row
  int64_t strict_hit = -1;
  bool loose_hit = read && read_then_write(e.req.kind);
  for (int64_t s : live_) {
    const Entry& x = entries_[s];
    if (s == e.seq || x.bank() != b || x.row() != row) continue;
    loose_hit = true;
    const Need n = x.need();
    const int64_t since = x.reads_done > 0 ? x.last_read_done : x.enq;
    if (since <= t - 3 && x.forward != Forward::kMust && (n == Need::kRead || n == Need::kWrite)) strict_hit = s;
  }
  for (int64_t s : recent_done_) {
    const Entry& x = entries_[s];
    if (x.bank() == b && x.row() == row && x.complete_cycle >= t - 2) loose_hit = true;
  }
  if (ap) {
    expect(kDirection, strict_hit < 0, t, [&] {
      return text("expected %s without auto-precharge for seq %lld (seq %lld also hits b%d r%d), seen %s",
                  read ? "RD" : "WR", (long long)e.seq, (long long)strict_hit, b, row, col_name(o.col_cmd));
    });
  } else {
    expect(kDirection, loose_hit, t, [&] {
      return text("expected %s for seq %lld (no other queued entry hits b%d r%d), seen %s", read ? "RDA" : "WRA",
                  (long long)e.seq, b, row, col_name(o.col_cmd));
    });
  }

  // Check that the oldest ready hit of the same class goes first, unless an urgent maintenance read goes
  // ahead of it
  const bool first = is_maint(e.req.kind) && read && t - e.enq >= cfg_.maint_age_cap - 8;
  for (int64_t s : live_) {
    if (first || s >= e.seq) break;
    const Entry& x = entries_[s];
    if (x.bank() != b || x.row() != row || x.ready_run_prev < kPickRun) continue;
    const Need n = x.need();
    bool same = false;
    if (!read) same = n == Need::kWrite;
    else if (plain_read) same = n == Need::kRead;
    else same = n == Need::kRead && either_direction_read(x.req.kind);
    if (same) {
      fail(kDirection, t,
           text("expected older seq %lld (%s, ready %d cycles) before seq %lld (%s) on b%d r%d, seen %s for seq %lld",
                (long long)s, kind_name(x.req.kind), x.ready_run_prev, (long long)e.seq, kind_name(e.req.kind), b,
                row, col_name(o.col_cmd), (long long)e.seq));
      break;
    }
  }

  // Check that younger hits stop while the oldest entry is urgent
  if (urgent_seq_prev_ >= 0 && urgent_seq_prev_ < e.seq && t - 1 - urgent_since_prev_ >= kUrgentSettle) {
    const Entry& u = entries_[urgent_seq_prev_];
    if (u.bank() == b && !u.complete) {
      fail(kBound, t,
           text("expected no younger column command to b%d while seq %lld (%s, age %lld) is urgent, seen %s for seq "
                "%lld",
                b, (long long)u.seq, kind_name(u.req.kind), (long long)(t - u.enq), col_name(o.col_cmd),
                (long long)e.seq));
    }
  }

  // Check that younger hits stop while an older maintenance read of the bank is urgent
  for (int64_t s : live_) {
    if (s >= e.seq) break;
    const Entry& m = entries_[s];
    if (m.bank() != b || m.murg_since < 0 || t - 1 - m.murg_since < kUrgentSettle) continue;
    fail(kBound, t,
         text("expected no younger column command to b%d while maintenance read seq %lld (%s, age %lld) is urgent, "
              "seen %s for seq %lld",
              b, (long long)m.seq, kind_name(m.req.kind), (long long)(t - m.enq), col_name(o.col_cmd),
              (long long)e.seq));
    break;
  }

  // Check the write drain
  if (plain_read) {
    bool draining = t - kDrainWindow >= 0;
    for (int64_t c = t - kDrainWindow; draining && c < t; c++) {
      const CycleRecord& r = rec_[c];
      draining = r.issuable_writes >= cfg_.wr_high + 1 && r.write_ready && !r.urgent && !r.stall && !r.hold;
    }
    if (draining) {
      fail(kDirection, t,
           text("expected write drain with %d issuable host writes (wr_high %d) and a write ready, seen %s for %s seq "
                "%lld",
                rec_[t - 1].issuable_writes, cfg_.wr_high, col_name(o.col_cmd), kind_name(e.req.kind),
                (long long)e.seq));
    }
  }
}

// A write that a read waits on forces a turn, so plain reads stop while it can issue
void Bench::count_turn_reads(int64_t t) {
  // Leave out the reads of an urgent read's share, and count again for every forcing write after it
  if (share_run_ >= kTurnYield - kShareSlack) {
    fig_.share_reads++;
    for (int64_t w : turn_writers_) entries_[w].turn_count = 0;
    return;
  }
  for (int64_t w : turn_writers_) {
    Entry& e = entries_[w];
    if (e.complete) continue;
    e.turn_count++;
    fig_.max_turn = std::max(fig_.max_turn, e.turn_count);
    if (e.turn_count > kTurnReads && !e.turn_reported) {
      e.turn_reported = true;
      fail(kBound, t,
           text("expected a turn to writes for %s seq %lld (%s), which a read waits on, seen %lld plain reads issue "
                "while it could issue",
                kind_name(e.req.kind), (long long)e.seq, line_text(e.req.addr).c_str(), (long long)e.turn_count));
    }
  }
}

void Bench::timing_step(int64_t t, const Outputs& o, bool aux) {
  tb::PhyCycle in;
  in.init_req = true;
  in.init_done = true;
  if (o.row_cmd != kRowNop) {
    in.row.cycle = t;
    in.row.code = o.row_cmd;
    in.row.bank = o.row_bank;
    in.row.addr = o.row_row;
  }
  if (o.col_cmd != kColNop) {
    in.col.cycle = t;
    in.col.column = true;
    in.col.code = o.col_cmd;
    in.col.bank = o.col_bank;
    in.col.addr = o.col_col;
  }
  timing_.step(t, in);
  const auto& captured = tb::Report::get().captured();
  for (size_t k = captured_seen_; k < captured.size(); k++) {
    fail(kTiming, t,
         text("expected a legal command (%s row command), seen %s", aux ? "aux" : "scheduler", captured[k].c_str()));
  }
  captured_seen_ = captured.size();
  if (captured_seen_ > 4096) {
    tb::Report::get().capture(true);
    captured_seen_ = 0;
  }
  if (o.row_cmd != kRowNop || o.col_cmd != kColNop) pass(kTiming);
}

void Bench::check_enqueue(int64_t t, const Outputs& o, bool accepted[kSources]) {
  const int limits[kSources] = {kCbSlots, kHostSlots, kMaintSlots};
  const int lent = std::max(0, live_count_[kSrcCb] - kCbSlots);
  const int64_t kept = host_done_ - host_freed_;
  const int64_t lent_bound = t >= 3 ? std::max<int64_t>(0, rec_[t - 1].acc[kSrcCb] - rec_[t - 3].comp[kSrcCb] - kCbSlots) : 0;

  // Check a loan beyond the reserved entries against the kept host credits and the shared host share
  if (o.ready[kSrcCb] && live_count_[kSrcCb] >= kCbSlots) {
    const bool ok = lent < kCbLoanSlots && lent < kept && live_count_[kSrcHost] + lent < kHostSlots;
    expect(kEnqueue, ok, t, [&] {
      return text("expected cb ready low with %d loans, %lld kept host credits and %d host entries, seen high", lent,
                  (long long)kept, live_count_[kSrcHost]);
    });
  }
  expect(kEnqueue, !o.ready[kSrcHost] || live_count_[kSrcHost] + lent < kHostSlots, t, [&] {
    return text("expected host ready low with %d host entries and %d loans, seen high", live_count_[kSrcHost], lent);
  });

  for (int s = 0; s < kSources; s++) {
    // Check ready against the room in registered state
    const int limit = s == kSrcCb ? kCbSlots + kCbLoanSlots : limits[s];
    expect(kEnqueue, !o.ready[s] || live_count_[s] < limit, t, [&] {
      return text("expected %s ready low with %d of %d entries in use, seen high", s == kSrcCb ? "cb" : s == kSrcHost ? "host" : "maint",
                  live_count_[s], limit);
    });

    // Check that ready returns once there is room
    const int64_t in_use = (t >= 3 ? rec_[t - 1].acc[s] - rec_[t - 3].comp[s] : 0);
    bool room = in_use < limits[s];
    if (s == kSrcHost) room = room && in_use + lent_bound < kHostSlots && host_write_live_ < kHostWriteSlots - 1;
    // Let a source wait while one of higher priority presents, since the age cap bounds maintenance
    bool higher = false;
    for (int h = 0; h < s; h++) higher = higher || src_[h].valid;
    ready_low_[s] = (src_[s].valid && !o.ready[s] && room && !higher) ? ready_low_[s] + 1 : 0;
    if (ready_low_[s] == kReadyLowLimit) {
      fail(kEnqueue, t,
           text("expected %s ready within %d cycles of waiting with %lld of %d entries in use, seen it low",
                s == kSrcCb ? "cb" : s == kSrcHost ? "host" : "maint", kReadyLowLimit, (long long)in_use, limits[s]));
    }
  }

  // Take cb first, then host, then maintenance
  accepted[kSrcCb] = src_[kSrcCb].valid && o.ready[kSrcCb];
  accepted[kSrcHost] = !accepted[kSrcCb] && src_[kSrcHost].valid && o.ready[kSrcHost];
  accepted[kSrcMaint] = !accepted[kSrcCb] && !accepted[kSrcHost] && src_[kSrcMaint].valid && o.ready[kSrcMaint];

  // Check that waiting maintenance wins within maint_age_cap cycles
  const int64_t maint_use = (t >= 3 ? rec_[t - 1].acc[kSrcMaint] - rec_[t - 3].comp[kSrcMaint] : 0);
  if (src_[kSrcMaint].valid && !accepted[kSrcMaint] && maint_use < kMaintSlots) {
    maint_wait_++;
    fig_.max_maint_wait = std::max(fig_.max_maint_wait, maint_wait_);
    if (maint_wait_ == cfg_.maint_age_cap + 2) {
      fail(kEnqueue, t,
           text("expected maintenance to win within maint_age_cap %d cycles of waiting, seen %lld cycles without (host "
                "valid %d ready %d, cb valid %d ready %d)",
                cfg_.maint_age_cap, (long long)maint_wait_, src_[kSrcHost].valid, o.ready[kSrcHost], src_[kSrcCb].valid,
                o.ready[kSrcCb]));
    }
  } else {
    if (accepted[kSrcMaint] && maint_wait_ > 0) pass(kEnqueue);
    maint_wait_ = 0;
  }
  pass(kEnqueue);
}

void Bench::apply_inputs(int64_t t) {
  if (drive_buf_) {
    const int slot = drive_buf_idx_;
    slot_ready_[slot] = t;
    if (slot_owner_[slot] >= 0) {
      Entry& e = entries_[slot_owner_[slot]];
      if (e.data_ready == INT64_MAX) e.data_ready = t;
    }
  }
  if (drive_pool_) credit_++;
  if (drive_rd_ && drive_rd_item_.held) {
    // Repeat a read whose check column was not held, without counting a decode
    const ReadReturn& r = drive_rd_item_;
    Entry& e = entries_[r.seq];
    inflight_--;
    e.reads_issued--;
    e.last_read_done = t;
    if (e.req.kind == kHostRd) credit_++;
    fig_.held_replays++;
  } else if (drive_rd_) {
    const ReadReturn& r = drive_rd_item_;
    Entry& e = entries_[r.seq];
    inflight_--;
    e.reads_done++;
    e.last_read_done = t;
    e.last_ue = r.ue;
    e.last_ce = r.ce;
    if (r.ue) e.ue_count++;
    const int k = e.req.kind;
    if (k == kHostRd) {
      if (e.reads_done == 1 && r.ue) {
        credit_++;
      } else {
        complete(e, t, true);
        pool_queue_.push(t + rng_.range(1, cfg_.pool_delay_max));
      }
    } else if (read_then_write(k)) {
      if (e.reads_done == 1 && r.ue) {
      } else if (k == kScrub && !r.ue && !r.ce) {
        fig_.clean_scrubs++;
        complete(e, t, true);
      } else if (k == kScrub && r.ue) {
        fig_.failed_scrubs++;
        complete(e, t, true);
      } else {
        e.write_needed = true;
      }
    } else if (k == kCbFill) {
      // Drop a fill whose first read is uncorrectable until it is read again, else land it
      CcolLine* l = e.req.line >= 0 ? &lines_[e.req.line] : nullptr;
      if (e.reads_done == 1 && r.ue) {
        if (l) l->read_ok_from = kNever;
      } else {
        if (l) {
          l->state = CcolLine::kPresent;
          l->landed_at = t;
          l->write_ok_from = t + 1;
        }
        complete(e, t, true);
      }
    } else {
      complete(e, t, true);
    }
  }
}

void Bench::enqueue(int64_t t, const Request& r) {
  Entry e;
  e.seq = int64_t(entries_.size());
  e.req = r;
  e.enq = t;
  e.older_at_enq = int(live_.size());
  auto& list = line_entries_[r.addr];
  for (auto it = list.rbegin(); it != list.rend(); ++it) {
    const Entry& older = entries_[*it];
    if (e.target_near < 0 && older.valid_at(t)) e.target_near = older.seq;
    if (!older.complete) {
      e.target_far = older.seq;
      break;
    }
  }
  if (r.kind == kHostRd) {
    // Require a forward directly behind a pending full write and allow one through another read
    const int64_t near = forward_source(e.target_near), far = forward_source(e.target_far);
    const bool direct = e.target_near == e.target_far && near == e.target_near;
    if (near >= 0 || far >= 0) {
      e.forward = direct ? Forward::kMust : Forward::kMay;
      e.forward_from = near >= 0 ? near : far;
    }
  }
  if (r.kind == kCbFill && e.target_far >= 0 && entries_[e.target_far].req.kind == kCbWb) fig_.wb_then_fill++;

  // Count entries whose youngest older entry of the line leaves in the enqueue cycle
  if (e.target_near >= 0 && e.target_near != e.target_far) {
    const int older = entries_[e.target_near].req.kind;
    if (r.kind == kHostWr && older == kHostWr) fig_.freed_write++;
    if (r.kind == kHostRd && older == kHostRmw) fig_.freed_partial++;
    if (r.kind == kHostRd && older == kHostRd) fig_.freed_read++;
  }
  if (e.target_near >= 0 && entries_[e.target_near].req.kind == kHostRd &&
      entries_[e.target_near].forward != Forward::kNo && forward_source(e.target_near) >= 0)
    fig_.chained++;
  const auto it = seq_version_.find(r.addr);
  e.expect_version = it == seq_version_.end() ? 0 : it->second;
  if (writes_new_data(r.kind)) {
    e.new_version = next_version_++;
    seq_version_[r.addr] = e.new_version;
  }
  if (needs_buffer(r.kind)) {
    e.data_ready = slot_ready_[r.buf];
    slot_owner_[r.buf] = e.seq;
  }
  id_owner_[r.id()] = e.seq;
  entries_.push_back(e);
  live_.push_back(e.seq);
  list.push_back(e.seq);
  live_count_[r.source]++;
  if (is_host_write(r.kind)) host_write_live_++;
  acc_total_[r.source]++;
  fig_.entries[r.kind]++;

  if (cfg_.pattern == Pattern::kDr2 && r.kind == kHostRmw) {
    dr2_set_.push_back(e.seq);
    dr2_last_enq_ = t;
  }
  if (cfg_.pattern == Pattern::kDr3 && r.addr == dr3_line_ && r.kind == kHostRd) dr3_reads_.push_back(e.seq);
  if (cfg_.pattern == Pattern::kMigrateBatch && r.kind == kMigrate) batch_set_.push_back(e.seq);
  if (cfg_.pattern == Pattern::kUrgentTurn && r.kind == kHostRd) turn_read_ = e.seq;
  if (episode_count() > 0 && victim_sent_ && victim_seq_ < 0 && r.kind == kHostRd && r.addr == victim_addr_) {
    victim_seq_ = e.seq;
    victim_bound_ = cfg_.age_cap + kHeadBound * (e.older_at_enq + 1) + kHeadMargin;
  }
  if (cfg_.pattern == Pattern::kForwardChain && r.addr == fwd_line_ && episode_phase_ > 0) {
    if (r.kind == kHostWr) fwd_write_seq_ = e.seq;
    if (r.kind == kHostRd) fwd_reads_.push_back(e.seq);
  }
}

void Bench::complete(Entry& e, int64_t t, bool decoded) {
  if (e.complete) {
    fail(kCompletion, t, text("expected seq %lld to complete once, seen it complete again", (long long)e.seq));
    return;
  }
  if (e.req.pinned) unpin_due_.push_back({decoded ? t + 1 : t, decoded ? 1 : 0, e.req.line, e.seq});
  e.complete = true;
  e.complete_cycle = t;
  live_.erase(std::find(live_.begin(), live_.end(), e.seq));
  recent_done_.push_back(e.seq);
  live_count_[e.req.source]--;
  comp_total_[e.req.source]++;
  if (is_host_write(e.req.kind)) host_write_live_--;
  if (is_host(e.req.kind)) host_done_++;
  if (e.dut_index >= 0 && index_owner_[e.dut_index] == e.seq) index_owner_[e.dut_index] = -1;
  id_release_.push_back({t + kIdDelay, e.req.id()});
  if (e.req.source == kSrcMaint) {
    slot_busy_[e.req.buf] = false;
    slot_free_at_[e.req.buf] = t + 1;
    slot_owner_[e.req.buf] = -1;
  }
  fig_.max_wait = std::max(fig_.max_wait, t - e.enq);
  fig_.max_bound_use = std::max(fig_.max_bound_use, 100 * e.waited / (cfg_.age_cap + (e.older_at_enq + 1) * kEntryBound));
  if (!e.bound_reported) pass(kBound);
  if (e.turn_count > 0 && !e.turn_reported) pass(kBound);
  auto& list = line_entries_[e.req.addr];
  while (!list.empty() && entries_[list.front()].complete && entries_[list.front()].complete_cycle < t - 8 &&
         list.size() > 1)
    list.erase(list.begin());
}

// Bound the first read of each maintenance entry, counting the cycles in which it could issue and its bank is
// neither stalled nor held by an older urgent entry, and check that one turn to writes serves a batch of
// migrations once each waits on its write
void Bench::check_maint(int64_t t) {
  if (cfg_.pattern == Pattern::kMaintRead || cfg_.pattern == Pattern::kUrgentTurn) {
    // Forced turns to writes may hold an urgent read for kTurnYield cycles before it goes ahead of them
    const int64_t extra = cfg_.pattern == Pattern::kUrgentTurn ? kMaintReadBound + kTurnYield : kMaintReadBound;
    for (int64_t s : live_) {
      Entry& e = entries_[s];
      if (!is_maint(e.req.kind) || e.reads_issued > 0 || e.need() != Need::kRead) continue;
      if (!eligible(e, Need::kRead, t) || stall_bank(t, e.bank()) || older_urgent_in_bank(e, t)) continue;
      e.read_wait++;
      const int64_t bound = cfg_.maint_age_cap + extra;
      if (e.read_wait == bound + 1) {
        fail(kBound, t,
             text("expected the read of %s seq %lld (%s) within maint_age_cap %d + %lld cycles, seen it pending",
                  kind_name(e.req.kind), (long long)s, line_text(e.req.addr).c_str(), cfg_.maint_age_cap,
                  (long long)extra));
      }
    }
  }
  if (cfg_.pattern != Pattern::kMigrateBatch || batch_left_ > 0 || int(batch_set_.size()) < kBatchSize) return;

  bool all_write = batch_all_write_ < 0;
  bool done = true;
  for (int64_t s : batch_set_) {
    const Entry& e = entries_[s];
    done = done && e.complete;
    all_write = all_write && e.need() == Need::kWrite && eligible(e, Need::kWrite, t) &&
                t - e.enq >= cfg_.maint_age_cap + 4;
  }
  if (all_write) batch_all_write_ = t;
  if (!done) return;
  int written = 0;
  for (int64_t s : batch_set_) written += entries_[s].write_issued;
  expect(kBound, written == kBatchSize, t, [&] {
    return text("expected all %d migrations of the batch to write, seen %d writes", kBatchSize, written);
  });
  expect(kDirection, batch_all_write_ >= 0 && batch_plain_reads_ <= kTurnReads, t, [&] {
    return text("expected one turn to writes to serve the batch once every migration waited on its write, seen %s",
                batch_all_write_ < 0 ? "the batch complete before all waited"
                                     : text("%lld plain reads issue before the last write",
                                            (long long)batch_plain_reads_).c_str());
  });
  fig_.max_batch_reads = std::max(fig_.max_batch_reads, batch_plain_reads_);
  batches_++;
  batch_set_.clear();
  batch_all_write_ = -1;
  batch_next_ = t + int64_t(kMaintSlots) * cfg_.maint_age_cap + 32;
}

bool Bench::stall_all(int64_t t) const {
  return hold_ || hold_prev_ || block_ == ~uint64_t{0} || powered_down_ || t < refab_at_ + kRfcab + 8 ||
         t < srx_at_ + kXs + 8 || t < pdx_at_ + kXp + 8;
}

bool Bench::stall_bank(int64_t t, int bank) const {
  return stall_all(t) || bit(block_, bank) || t < refpb_at_[bank] + kRfcpb + 8;
}

void Bench::cycle_checks(int64_t t, const Outputs& o) {
  CycleRecord& r = rec_[t];

  // Bound the oldest entry past the age cap
  if (!live_.empty()) {
    const Entry& oldest = entries_[live_.front()];
    if (oldest.seq != oldest_seq_) {
      oldest_seq_ = oldest.seq;
      oldest_count_ = 0;
      oldest_reported_ = false;
    }
    if (t - oldest.enq >= cfg_.age_cap && !stall_bank(t, oldest.bank())) oldest_count_++;
    fig_.max_oldest = std::max(fig_.max_oldest, oldest_count_);
    if (oldest_count_ > kOldestBound && !oldest_reported_) {
      oldest_reported_ = true;
      entries_[oldest.seq].bound_reported = true;
      const Need n = oldest.need();
      fail(kBound, t,
           text("expected oldest seq %lld (%s %s) to complete within %lld cycles after reaching age_cap %d, seen it "
                "pending (needs %s, reads %d/%d)",
                (long long)oldest.seq, kind_name(oldest.req.kind), line_text(oldest.req.addr).c_str(),
                (long long)kOldestBound, cfg_.age_cap,
                n == Need::kRead ? "read" : n == Need::kWrite ? "write" : n == Need::kForward ? "forward" : "nothing",
                oldest.reads_done, oldest.reads_issued));
    }
  }

  // Bound every entry serially
  for (int64_t s : live_) {
    Entry& e = entries_[s];
    if (!stall_all(t)) e.waited++;
    const int64_t bound = cfg_.age_cap + (e.older_at_enq + 1) * kEntryBound;
    if (e.waited > bound && !e.bound_reported) {
      e.bound_reported = true;
      fail(kBound, t,
           text("expected seq %lld (%s %s, %d older at enqueue) to complete within %lld cycles, seen it pending",
                (long long)s, kind_name(e.req.kind), line_text(e.req.addr).c_str(), e.older_at_enq, (long long)bound));
    }
  }

  // List the writes that a read waits on and that can issue, and restart the count of a write that dropped out
  const std::vector<int64_t> previous = turn_writers_;
  turn_writers_.clear();
  for (int64_t s : live_) {
    const Entry& w = entries_[s];
    if (w.need() == Need::kWrite && eligible(w, Need::kWrite, t) && !stall_bank(t, w.bank()) &&
        !older_urgent_in_bank(w, t) && waited_on(w, t)) {
      turn_writers_.push_back(s);
      if (w.req.kind == kCbWb && rec_[t].wb_wait) fig_.wb_forced++;
    }
  }
  for (int64_t w : previous) {
    if (std::find(turn_writers_.begin(), turn_writers_.end(), w) == turn_writers_.end()) entries_[w].turn_count = 0;
  }

  check_maint(t);
  check_victim(t);

  // Count the reads of the read bank that completed while the writes streamed
  if (cfg_.pattern == Pattern::kUrgentTurn && turn_read_ >= 0 && entries_[turn_read_].complete) {
    pass(kBound);
    if (t < kResetCycles + cfg_.cycles) turn_reads_done_++;
    turn_read_ = -1;
  }

  // Check the directed bounds
  if (cfg_.pattern == Pattern::kDr2 && !dr2_set_.empty()) {
    if (dr2_left_ == 0 && !stall_bank(t, dr2_bank_)) dr2_count_++;
    bool done = dr2_left_ == 0 && !(src_[kSrcHost].valid && src_[kSrcHost].req.kind == kHostRmw);
    for (int64_t s : dr2_set_) done = done && entries_[s].complete;
    if (done) {
      pass(kBound);
      dr2_episodes_++;
      dr2_set_.clear();
    } else if (dr2_count_ == kDr2Bound) {
      int open = 0;
      for (int64_t s : dr2_set_) open += !entries_[s].complete;
      fail(kBound, t,
           text("expected all 32 partial writes to b%d to complete within %lld cycles after the last was presented, "
                "seen %d pending",
                dr2_bank_, (long long)kDr2Bound, open));
    }
  }
  if (cfg_.pattern == Pattern::kDr3) {
    for (auto it = dr3_reads_.begin(); it != dr3_reads_.end();) {
      Entry& e = entries_[*it];
      if (e.complete) {
        pass(kBound);
        dr3_pairs_++;
        it = dr3_reads_.erase(it);
        continue;
      }
      if (!stall_bank(t, e.bank())) e.stall_free++;
      if (e.stall_free == kDr3Bound) {
        fail(kBound, t,
             text("expected host read seq %lld behind a partial write of %s to complete within %lld cycles, seen it "
                  "pending",
                  (long long)e.seq, line_text(e.req.addr).c_str(), (long long)kDr3Bound));
      }
      ++it;
    }
  }

  // Compare host frees with completions
  host_freed_ += o.host_free;
  r.host_done = host_done_;
  r.host_freed = host_freed_;
  expect(kCompletion, o.host_free <= 2, t, [&] { return text("expected host_free_o at most 2, seen %d", o.host_free); });
  if (t >= kResetCycles + 4) {
    const int64_t freed = rec_[t - 1].host_freed;
    const bool ok = freed <= host_done_ && freed + kCbLoanSlots >= rec_[t - 3].host_done;
    expect(kCompletion, ok, t, [&] {
      return text("expected %lld host entries freed by cycle %lld (between %lld and %lld completed), seen %lld",
                  (long long)freed, (long long)(t - 1), (long long)rec_[t - 3].host_done, (long long)host_done_,
                  (long long)freed);
    });
  }

  for (int s = 0; s < kSources; s++) {
    r.acc[s] = acc_total_[s];
    r.comp[s] = comp_total_[s];
  }
  r.live = int(live_.size());
  r.inflight = inflight_;
  for (int64_t s : live_) {
    const Entry& e = entries_[s];
    if (e.enq < t) r.live_before++;
    r.live_banks |= one(e.bank());
    const Need n = e.need();
    if (e.forward != Forward::kMust && (n == Need::kRead || n == Need::kWrite) && e.enq <= t - 2)
      r.need_banks |= one(e.bank());
  }
  check_status(t, o);
  recent_done_.erase(std::remove_if(recent_done_.begin(), recent_done_.end(),
                                    [&](int64_t s) { return entries_[s].complete_cycle < t - 4; }),
                     recent_done_.end());
}

// Status outputs lag the model by up to two cycles, so only settled states are compared
void Bench::check_status(int64_t t, const Outputs& o) {
  if (t < kResetCycles + kStatusLag + 1) return;
  bool all_empty = true, all_busy = true, none_flight = true, all_flight = true;
  uint64_t live_any = 0, need_all = ~uint64_t{0};
  for (int64_t c = t - kStatusLag + 1; c <= t; c++) {
    const CycleRecord& r = rec_[c];
    all_empty = all_empty && r.live == 0 && !r.accepted;
    // An entry enqueued in the cycle that the last one issues is not yet valid in the queue
    all_busy = all_busy && r.live_before > 0;
    none_flight = none_flight && r.inflight == 0;
    all_flight = all_flight && r.inflight > 0;
    live_any |= r.live_banks;
    need_all &= r.need_banks;
  }
  if (all_empty) expect(kCompletion, o.empty, t, [&] { return std::string("expected empty_o with no entries queued, seen 0"); });
  if (all_busy) expect(kCompletion, !o.empty, t, [&] { return std::string("expected empty_o low with entries queued, seen 1"); });
  if (none_flight)
    expect(kCompletion, !o.inflight, t, [&] { return std::string("expected inflight_o low with no read in flight, seen 1"); });
  if (all_flight)
    expect(kCompletion, o.inflight, t, [&] { return std::string("expected inflight_o with reads in flight, seen 0"); });
  live_any |= rec_[t - kStatusLag].live_banks;
  const uint64_t extra = o.bank_pending & ~live_any;
  const uint64_t missing = need_all & ~o.bank_pending;
  expect(kCompletion, extra == 0 && missing == 0, t, [&] {
    return text("expected bank_pending_o to cover banks %016llx and stay within %016llx, seen %016llx",
                (unsigned long long)need_all, (unsigned long long)live_any, (unsigned long long)o.bank_pending);
  });
}

// Cycle

void Bench::cycle(bool traffic) {
  const int64_t t = now_;
  rec_.emplace_back();
  Outputs o = sample();

  present_lines(t, traffic);
  if (traffic) plan_sources(t);
  for (auto it = id_release_.begin(); it != id_release_.end();) {
    if (it->first <= t) {
      id_owner_[it->second] = -1;
      id_free_.push_back(it->second);
      it = id_release_.erase(it);
    } else {
      ++it;
    }
  }

  // Drive the datapath returns of this cycle
  drive_buf_ = !buf_queue_.empty() && buf_queue_.top().first <= t;
  if (drive_buf_) {
    drive_buf_idx_ = buf_queue_.top().second;
    buf_queue_.pop();
  }
  drive_rd_ = !rd_queue_.empty() && rd_queue_.front().due == t;
  if (!rd_queue_.empty() && rd_queue_.front().due < t) {
    fail(kRetry, t, "expected one read return per cycle, seen two due together");
    rd_queue_.pop_front();
  }
  if (drive_rd_) {
    drive_rd_item_ = rd_queue_.front();
    rd_queue_.pop_front();
    // Answer held for a pinned read whose slot access came before its line's fill landed
    const Entry& e = entries_[drive_rd_item_.seq];
    if (e.req.pinned && e.reads_issued > e.reads_done) {
      drive_rd_item_.held = !(lines_[e.req.line].landed_at <= e.last_read_issue + kSlotDepth);
    }
  }
  drive_pool_ = !pool_queue_.empty() && pool_queue_.top() <= t;
  if (drive_pool_) pool_queue_.pop();

  update_lines(t);
  plan_wb_wait(t);
  plan_pulses(t, traffic);
  take_aux_answer(t, o);
  hold_prev_ = hold_;
  aux_req_ = plan_aux(t, o, traffic);
  // Present no aux request under hold, as the PC does
  if (hold_) aux_req_.valid = false;
  drive(aux_req_);
  top_->eval();
  sample_ready(o);
  if (t % 8 == 3) probe_ready(t, o);

  CycleRecord& r = rec_[t];
  r.hold = hold_prev_;
  r.block = block_;
  r.stall = stall_all(t);

  compute_runs(t, o);
  process_outputs(t, o);
  check_stage(t, o);
  aux_sent_ = aux_req_;

  bool accepted[kSources] = {};
  check_enqueue(t, o, accepted);
  if (accepted[kSrcCb] && cfg_.pattern == Pattern::kFillFull && ff_released_ >= 0 && ff_taken_ < 0 &&
      src_[kSrcCb].req.kind == kCbFill && src_[kSrcCb].req.line == ff_line_) {
    ff_taken_ = t;
    fig_.fill_full++;
    expect(kEnqueue, t - ff_released_ <= kFillEnterLimit, t, [&] {
      return text("expected the fill of line %d to enter within %lld cycles while %d host entries were queued, seen "
                  "%lld cycles",
                  ff_line_, (long long)kFillEnterLimit, kHostSlots, (long long)(t - ff_released_));
    });
  }
  if (t >= cfg_.trace_from && t <= cfg_.trace_to) trace(t, o, accepted);
  apply_inputs(t);
  for (int s = 0; s < kSources; s++) {
    if (!accepted[s]) continue;
    enqueue(t, src_[s].req);
    src_[s].valid = false;
    r.accepted = true;
  }
  cycle_checks(t, o);
  check_unpins(t, o);

  tick();
  now_++;
}

// Compare the pin releases with the entries that held a pin and completed
void Bench::check_unpins(int64_t t, const Outputs& o) {
  for (int k = 0; k < 2; k++) {
    const bool seen = (o.unpin_valid >> k) & 1;
    auto it = std::find_if(unpin_due_.begin(), unpin_due_.end(),
                           [&](const UnpinExpect& u) { return u.cycle == t && u.slot == k; });
    if (it == unpin_due_.end()) {
      expect(kCcol, !seen, t, [&] {
        return text("expected no pin release on slot %d, seen one for line %d", k, o.unpin_line[k]);
      });
      continue;
    }
    const UnpinExpect u = *it;
    unpin_due_.erase(it);
    expect(kCcol, seen && o.unpin_line[k] == u.line, t, [&] {
      return text("expected the release of line %d on slot %d for %s seq %lld, seen %s", u.line, k,
                  kind_name(entries_[u.seq].req.kind), (long long)u.seq,
                  seen ? text("line %d", o.unpin_line[k]).c_str() : "none");
    });
    fig_.unpins++;
    release_due_.push_back({t + kReleaseDelay, u.line});
  }
  for (auto it = unpin_due_.begin(); it != unpin_due_.end();) {
    if (it->cycle < t) {
      fail(kCcol, t, text("expected the release of line %d in cycle %lld for seq %lld, seen none", it->line,
                          (long long)it->cycle, (long long)it->seq));
      it = unpin_due_.erase(it);
    } else {
      ++it;
    }
  }
}

void Bench::trace(int64_t t, const Outputs& o, bool accepted[kSources]) {
  std::string in;
  const char* names[kSources] = {"cb", "host", "maint"};
  for (int s = 0; s < kSources; s++) {
    if (src_[s].valid)
      in += text(" %s%s%s %s %s id%d", names[s], o.ready[s] ? "" : "(not ready)", accepted[s] ? "(taken)" : "",
                 kind_name(src_[s].req.kind), line_text(src_[s].req.addr).c_str(), src_[s].req.id());
    else if (!o.ready[s])
      in += text(" %s not ready", names[s]);
  }
  if (drive_buf_) in += text(" buf%d", drive_buf_idx_);
  if (drive_rd_)
    in += text(" rd_done e%d seq%lld%s%s", drive_rd_item_.index, (long long)drive_rd_item_.seq,
               drive_rd_item_.ue ? " ue" : "", drive_rd_item_.ce ? " ce" : "");
  if (drive_pool_) in += " pool_free";
  if (aux_req_.valid) in += text(" aux %s b%d%s", row_name(aux_req_.cmd), aux_req_.bank, o.aux_ready ? "" : "(not ready)");
  if (hold_) in += " hold";
  if (block_) in += text(" block %016llx", (unsigned long long)block_);
  std::string out;
  if (o.row_cmd != kRowNop) out += text(" %s b%d r%d", row_name(o.row_cmd), o.row_bank, o.row_row);
  if (o.col_cmd != kColNop || o.kind == kForward)
    out += text(" %s %s e%d id%d seq%lld buf%d %s%s%s", col_name(o.col_cmd), kind_name(o.kind), o.entry,
                o.port * 64 + o.tag, (long long)id_owner_[o.port * 64 + o.tag], o.buf, line_text(o.addr).c_str(),
                o.retry ? " retry" : "", o.poison ? " poison" : "");
  if (o.host_free) out += text(" free%d", o.host_free);
  std::printf("trace %lld in:%s | out:%s | live %zu credit %d inflight %d%s%s\n", (long long)t, in.c_str(), out.c_str(),
              live_.size(), credit_, inflight_, o.empty ? " empty" : "", o.inflight ? " inflight_o" : "");

  // List the queue at the end of the window
  if (t != cfg_.trace_to) return;
  for (int64_t s : live_) {
    const Entry& e = entries_[s];
    const Need n = e.need();
    std::printf("trace   seq %lld id%d e%d %s %s enq %lld older %lld/%lld fwd %d from %lld need %s eligible %d "
                "ready %d reads %d/%d ue %d data %s\n",
                (long long)s, e.req.id(), e.dut_index, kind_name(e.req.kind), line_text(e.req.addr).c_str(),
                (long long)e.enq, (long long)e.target_near, (long long)e.target_far, int(e.forward),
                (long long)e.forward_from,
                n == Need::kRead ? "read" : n == Need::kWrite ? "write" : n == Need::kForward ? "forward" : "none",
                eligible(e, n, t), e.ready_run, e.reads_done, e.reads_issued, e.ue_count,
                !needs_buffer(e.req.kind) ? "-" : e.data_ready <= t ? "ready" : "waiting");
  }
  std::printf("trace   open %016llx rd_ok %016llx wr_ok %016llx act_ok %016llx pre_ok %016llx\n",
              (unsigned long long)o.open, (unsigned long long)o.rd_ok, (unsigned long long)o.wr_ok,
              (unsigned long long)o.act_ok, (unsigned long long)o.pre_ok);
}

void Bench::final_checks() {
  const int64_t t = now_;
  int reported = 0;
  for (int64_t s : live_) {
    const Entry& e = entries_[s];
    if (reported++ < 4) {
      fail(kCompletion, t,
           text("expected seq %lld (%s %s, enqueued %lld) complete after the drain, seen it queued (reads %d/%d, "
                "written %d)",
                (long long)s, kind_name(e.req.kind), line_text(e.req.addr).c_str(), (long long)e.enq, e.reads_done,
                e.reads_issued, e.write_issued));
    } else {
      checks_[kCompletion]++;
      fails_[kCompletion]++;
    }
  }
  expect(kCcol, cb_fifo_.empty(), t, [&] {
    return text("expected every fill and writeback of the lines presented, seen %zu waiting", cb_fifo_.size());
  });
  for (int s = 0; s < kSources; s++) {
    expect(kEnqueue, !src_[s].valid, t, [&] {
      return text("expected the %s request (%s) accepted before the end, seen it still waiting",
                  s == kSrcCb ? "cb" : s == kSrcHost ? "host" : "maint", kind_name(src_[s].req.kind));
    });
  }
  const Outputs o = sample();
  expect(kCompletion, o.empty, t, [&] { return std::string("expected empty_o at the end, seen 0"); });
  expect(kCompletion, !o.inflight, t, [&] { return std::string("expected inflight_o low at the end, seen 1"); });
  expect(kCompletion, host_freed_ == host_done_, t, [&] {
    return text("expected %lld host entries freed in total, seen %lld", (long long)host_done_, (long long)host_freed_);
  });
  expect(kCompletion, credit_ == kPoolDepth, t,
         [&] { return text("expected all %d pool credits back, seen %d", kPoolDepth, credit_); });
  for (const auto& kv : seq_version_) {
    const auto it = dram_version_.find(kv.first);
    const int64_t stored = it == dram_version_.end() ? 0 : it->second;
    expect(kOrder, stored == kv.second, t, [&] {
      return text("expected line %s to hold version %lld at the end, seen version %lld", line_text(kv.first).c_str(),
                  (long long)kv.second, (long long)stored);
    });
  }
  for (const UnpinExpect& u : unpin_due_) {
    fail(kCcol, t, text("expected the release of line %d in cycle %lld for seq %lld, seen none by the end", u.line,
                        (long long)u.cycle, (long long)u.seq));
  }
  int pins = 0;
  for (const CcolLine& l : lines_) pins += l.pins;
  expect(kCcol, pins == int(release_due_.size()), t, [&] {
    return text("expected every pin released by the end, seen %d pins and %zu releases on their way", pins,
                release_due_.size());
  });
  if (cfg_.pin_rate > 0) {
    expect(kCcol, fig_.pinned_reads > 0 && fig_.pinned_writes > 0 && fig_.held_replays > 0 && fig_.ok_waits > 0, t, [&] {
      return text("expected pinned reads, pinned writes, held replays and waits on the line flags, seen %lld, %lld, "
                  "%lld and %lld",
                  (long long)fig_.pinned_reads, (long long)fig_.pinned_writes, (long long)fig_.held_replays,
                  (long long)fig_.ok_waits);
    });
  }
  if (cfg_.pattern == Pattern::kFreedEntry) {
    expect(kOrder, fig_.freed_write > 0 && fig_.freed_partial > 0 && fig_.freed_read > 0, t, [&] {
      return text("expected a full write behind a full write, a read behind a partial write and a read behind a read, "
                  "each enqueued in the cycle that the older entry leaves, seen %lld, %lld and %lld",
                  (long long)fig_.freed_write, (long long)fig_.freed_partial, (long long)fig_.freed_read);
    });
  }
  if (cfg_.wb_wait_rate > 0) {
    expect(kBound, fig_.wb_forced > 0, t, [&] {
      return text("expected an issuable writeback while a lookup waited, seen none in %lld waits",
                  (long long)fig_.wb_waits);
    });
  }
  if (cfg_.mode == AddrMode::kCcolBanks) {
    expect(kBound, fig_.head_flag_waits > 0 && fig_.wb_then_fill > 0, t, [&] {
      return text("expected an oldest entry past the cap to wait on its line flag and a fill behind a writeback, seen "
                  "%lld cycles and %lld fills",
                  (long long)fig_.head_flag_waits, (long long)fig_.wb_then_fill);
    });
  }
  if (cfg_.pattern == Pattern::kFillHits) {
    expect(kBound, fh_episodes_ >= 8 && fig_.head_flag_waits > 0 && fig_.wb_then_fill > 0, t, [&] {
      return text("expected at least 8 reads that pin line 0, an oldest entry past the cap waiting on its line flag "
                  "and a fill behind a writeback, seen %d reads, %lld cycles and %lld fills",
                  fh_episodes_, (long long)fig_.head_flag_waits, (long long)fig_.wb_then_fill);
    });
  }
  if (cfg_.pattern == Pattern::kFillFull) {
    expect(kEnqueue, fig_.fill_full > 0, t,
           [&] { return std::string("expected a fill to enter behind 52 queued host entries, seen none"); });
  }
  const int errors = context_->errorCount();
  expect(kAssert, errors == 0, t, [&] { return text("expected no RTL assertion failure, seen %d", errors); });
  if (cfg_.pattern == Pattern::kMaintRead) {
    expect(kBound, fig_.maint_reads > 0, t, [&] { return std::string("expected maintenance reads, seen none"); });
  }
  if (cfg_.pattern == Pattern::kMigrateBatch) {
    expect(kDirection, batches_ > 0, t, [&] { return std::string("expected a finished migration batch, seen none"); });
  }
  if (cfg_.pattern == Pattern::kDr2) {
    expect(kBound, dr2_episodes_ > 0, t, [&] { return std::string("expected a finished 32-write episode, seen none"); });
  }
  if (cfg_.pattern == Pattern::kDr3) {
    expect(kBound, dr3_pairs_ > 0, t, [&] { return std::string("expected a finished write-and-read pair, seen none"); });
  }
  if (cfg_.pattern == Pattern::kUrgentTurn) {
    expect(kBound, turn_reads_done_ >= 8 && fig_.maint_reads > 0, t, [&] {
      return text("expected at least 8 reads of b%d and a maintenance read to complete under the write stream, seen %d "
                  "and %lld",
                  turn_bank_, turn_reads_done_, (long long)fig_.maint_reads);
    });
  }
  if (episode_count() > 0) {
    expect(kBound, episodes_done_ > 0, t, [&] { return std::string("expected a finished episode, seen none"); });
  }
}

void Bench::run() {
  tb::Report::get().capture(true);
  std::printf("stream %s: seed %llu, %lld cycles, age_cap %d, wr_high %d, wr_low %d\n", cfg_.name.c_str(),
              (unsigned long long)cfg_.seed, (long long)cfg_.cycles, cfg_.age_cap, cfg_.wr_high, cfg_.wr_low);
  std::fflush(stdout);

  // Hold reset while the checker sees the init sequence that the PHY interface would issue
  top_->rst_ni = 1;
  top_->clk_i = 0;
  drive(AuxRequest{});
  top_->eval();
  top_->rst_ni = 0;
  context_->assertOn(true);
  top_->eval();
  const int mrs_values[4] = {kRl, kWl, kWr, kRtp};
  for (; now_ < kResetCycles; now_++) {
    rec_.emplace_back();
    const Outputs o = sample();
    expect(kMasking, o.row_cmd == kRowNop && o.col_cmd == kColNop, now_,
           [&] { return text("expected no command in reset, seen row %s column %s", row_name(o.row_cmd), col_name(o.col_cmd)); });
    tb::PhyCycle in;
    in.init_req = now_ >= 1;
    in.init_done = now_ >= 1;
    if (now_ >= 3 && now_ <= 27 && (now_ - 3) % 8 == 0) {
      const int index = int((now_ - 3) / 8);
      in.row = tb::Cmd{now_, false, kRowMrs, index, mrs_values[index]};
    }
    if (now_ == 35) in.row = tb::Cmd{now_, false, kRowRefab, 0, 0};
    timing_.step(now_, in);
    tick();
  }
  captured_seen_ = tb::Report::get().captured().size();
  for (const auto& message : tb::Report::get().captured()) fail(kTiming, now_, "preamble: " + message);
  top_->rst_ni = 1;
  next_refpb_ = now_;
  next_refab_ = now_ + cfg_.refab_interval;
  dr3_next_ = now_ + 200;
  if (cfg_.measure_from >= 0) cfg_.measure_from += kResetCycles;

  const int64_t end = kResetCycles + cfg_.cycles;
  int64_t next_progress = kResetCycles + 5000;
  while (now_ < end && !episodes_finished()) {
    cycle(true);
    if (now_ >= next_progress) {
      std::printf("  %s: cycle %lld, %zu entries, %lld columns, %lld failures so far\n", cfg_.name.c_str(),
                  (long long)now_, entries_.size(), (long long)fig_.columns,
                  (long long)std::accumulate(std::begin(fails_), std::end(fails_), int64_t{0}));
      std::fflush(stdout);
      next_progress += 5000;
    }
  }

  // Drain without new requests while refresh continues
  const int64_t drain_end = now_ + kDrainLimit;
  int settle = 0;
  while (now_ < drain_end && settle < 16) {
    cycle(false);
    const bool quiet = live_.empty() && rd_queue_.empty() && pool_queue_.empty() && buf_queue_.empty() &&
                       cb_fifo_.empty() && !src_[0].valid && !src_[1].valid && !src_[2].valid;
    settle = quiet ? settle + 1 : 0;
  }
  final_checks();
  report();
}

void Bench::report() {
  if (cfg_.measure_from >= 0) {
    fig_.window_cycles = kResetCycles + cfg_.cycles - cfg_.measure_from;
    std::printf("  %s: column-slot use %.1f%% (%lld columns in %lld cycles)\n", cfg_.name.c_str(),
                100.0 * double(fig_.window_columns) / double(fig_.window_cycles), (long long)fig_.window_columns,
                (long long)fig_.window_cycles);
  }
  int64_t entries = 0;
  for (int64_t n : fig_.entries) entries += n;
  std::printf("  %s: %lld cycles, %lld entries (rd %lld wr %lld rmw %lld fill %lld wb %lld scrub %lld migrate %lld "
              "maint %lld raw %lld), %lld columns, %lld forwards, %lld host retries, %lld repeated read phases, %lld "
              "poisoned writes, %lld clean scrubs, %lld scrubs ended uncorrectable\n",
              cfg_.name.c_str(), (long long)now_, (long long)entries, (long long)fig_.entries[kHostRd],
              (long long)fig_.entries[kHostWr], (long long)fig_.entries[kHostRmw], (long long)fig_.entries[kCbFill],
              (long long)fig_.entries[kCbWb], (long long)fig_.entries[kScrub], (long long)fig_.entries[kMigrate],
              (long long)(fig_.entries[kMaintRd] + fig_.entries[kMaintWr]),
              (long long)(fig_.entries[kRawRd] + fig_.entries[kRawWr]), (long long)fig_.columns,
              (long long)fig_.forwards, (long long)fig_.host_retries, (long long)fig_.repeats, (long long)fig_.poisons,
              (long long)fig_.clean_scrubs, (long long)fig_.failed_scrubs);
  std::printf("  %s: %lld entries behind a forwarding read (%lld of them forwarded), %lld cycles with a write drain "
              "due, %lld activations closed without a column command, %d 32-write episodes, %d write-and-read pairs\n",
              cfg_.name.c_str(), (long long)fig_.chained, (long long)fig_.chained_forwards,
              (long long)fig_.drain_cycles, (long long)fig_.unused_acts, dr2_episodes_, dr3_pairs_);
  std::printf("  %s: %lld pinned entries (%lld reads and %lld writes issued), %lld cycles of pinned entries waiting on a "
              "line flag, %lld held replays, %lld repeated fills, %lld pin releases, %lld evictions, %lld fills behind "
              "a writeback of their column, %lld fills entered behind a full host part, %lld cycles of an oldest entry past "
              "the cap waiting on its line flag\n",
              cfg_.name.c_str(), (long long)fig_.pinned, (long long)fig_.pinned_reads, (long long)fig_.pinned_writes,
              (long long)fig_.ok_waits, (long long)fig_.held_replays, (long long)fig_.fill_retries,
              (long long)fig_.unpins, (long long)fig_.evictions, (long long)fig_.wb_then_fill,
              (long long)fig_.fill_full, (long long)fig_.head_flag_waits);
  std::printf("  %s: %lld lookups waited for a writeback (%lld cycles, %lld writeback cycles that the wait forced), entries "
              "enqueued as the older entry of their line left: %lld writes behind writes, %lld reads behind partial "
              "writes, %lld reads behind reads\n",
              cfg_.name.c_str(), (long long)fig_.wb_waits, (long long)fig_.wb_wait_cycles, (long long)fig_.wb_forced,
              (long long)fig_.freed_write, (long long)fig_.freed_partial, (long long)fig_.freed_read);
  std::printf("  %s: %lld RD and WR pairs put their data bursts in one cycle\n", cfg_.name.c_str(),
              (long long)timing_.burst_overlaps());
  std::printf("  %s: %lld maintenance first reads (longest counted wait %lld cycles), %d migration batches (at most "
              "%lld plain reads after all waited on their writes), staged aux wait at most %lld cycles, %lld staged PRE "
              "retired\n",
              cfg_.name.c_str(), (long long)fig_.maint_reads, (long long)fig_.max_maint_read, batches_,
              (long long)fig_.max_batch_reads, (long long)fig_.max_stage_wait, (long long)fig_.aux_retired);
  std::printf("  %s: aux PRE %lld REFPB %lld PREA %lld REFAB %lld PDE %lld SRE %lld\n", cfg_.name.c_str(),
              (long long)fig_.aux[kRowPre], (long long)fig_.aux[kRowRefpb], (long long)fig_.aux[kRowPrea],
              (long long)fig_.aux[kRowRefab], (long long)fig_.aux[kRowPde], (long long)fig_.aux[kRowSre]);
  std::printf("  %s: longest wait %lld cycles (%lld%% of its bound), oldest entry past the cap %lld cycles, %lld plain "
              "reads past a waited-on write, %lld plain reads in an urgent read's share, maintenance wait %lld cycles, aux "
              "wait %lld cycles\n",
              cfg_.name.c_str(), (long long)fig_.max_wait, (long long)fig_.max_bound_use, (long long)fig_.max_oldest,
              (long long)fig_.max_turn, (long long)fig_.share_reads, (long long)fig_.max_maint_wait,
              (long long)fig_.max_aux_wait);
  for (int g = 0; g < kGroups; g++) {
    const bool ok = checks_[g] > 0 && fails_[g] == 0;
    std::printf("  %s %-24s %s (%lld checks, %lld failures)\n", ok ? "PASS" : "FAIL", kGroupNames[g],
                cfg_.name.c_str(), (long long)checks_[g], (long long)fails_[g]);
    if (ok) passed_++;
    else failed_++;
  }
  std::fflush(stdout);
}

// Streams

std::vector<StreamConfig> streams(uint64_t seed) {
  std::vector<StreamConfig> list;
  auto add = [&](const char* name) -> StreamConfig& {
    StreamConfig c;
    c.name = name;
    c.seed = seed * 100 + list.size() + 1;
    list.push_back(c);
    return list.back();
  };

  StreamConfig& hot = add("hazard_hot");
  hot.host_rate = 0.7;
  hot.cb_rate = 0.06;
  hot.wb_wait_rate = 0.05;
  hot.maint_rate = 0.06;
  hot.ue_first = 0.08;

  StreamConfig& small = add("hazard_small_cap");
  small.age_cap = 40;
  small.wr_high = 12;
  small.wr_low = 4;
  small.hot_banks = 2;
  small.hot_cols = 3;
  small.ue_first = 0.1;

  StreamConfig& mixed = add("mixed_wide");
  mixed.mode = AddrMode::kMixed;
  mixed.host_rate = 0.8;
  mixed.ue_first = 0.03;

  StreamConfig& writes = add("write_heavy");
  writes.mode = AddrMode::kWide;
  writes.host_rate = 0.9;
  writes.w_host_rd = 3;
  writes.w_host_wr = 4;
  writes.w_host_rmw = 3;
  writes.ue_first = 0.02;

  StreamConfig& retry = add("retry_heavy");
  retry.hot_banks = 4;
  retry.w_host_rd = 5;
  retry.w_host_wr = 1;
  retry.w_host_rmw = 3;
  retry.maint_rate = 0.1;
  retry.w_maint_wr = 0;
  retry.w_raw_wr = 0;
  retry.w_scrub = 3;
  retry.w_migrate = 2;
  retry.ue_first = 0.3;
  retry.ue_second = 0.5;
  retry.ce = 0.3;

  StreamConfig& aux = add("aux_hold_power");
  aux.mode = AddrMode::kMixed;
  aux.host_rate = 0.7;
  aux.hold_rate = 0.004;
  aux.power_rate = 0.0015;
  aux.bare_pre_rate = 0.05;
  aux.block_rate = 0.01;
  aux.refab_interval = 2500;

  StreamConfig& maint = add("maint_age");
  maint.pattern = Pattern::kMaintAge;
  maint.mode = AddrMode::kUniform;
  maint.age_cap = 24;
  maint.host_rate = 1.0;
  maint.maint_rate = 1.0;
  maint.cb_rate = 0.2;
  maint.w_wb = 0;
  maint.w_migrate = 0;
  maint.w_maint_wr = 0;
  maint.w_raw_wr = 0;
  maint.w_raw_rd = 0;
  maint.ue_first = 0.02;

  StreamConfig& dr2 = add("dr2_partial_one_bank");
  dr2.pattern = Pattern::kDr2;
  dr2.mode = AddrMode::kUniform;
  dr2.age_cap = 1023;
  dr2.host_rate = 0.9;
  dr2.cb_rate = 0;
  dr2.maint_rate = 0;
  dr2.ue_first = 0.02;

  StreamConfig& dr3 = add("dr3_partial_under_stream");
  dr3.pattern = Pattern::kDr3;
  dr3.mode = AddrMode::kUniform;
  dr3.age_cap = 1023;
  dr3.host_rate = 1.0;
  dr3.cb_rate = 0;
  dr3.maint_rate = 0;
  dr3.ue_first = 0.02;
  dr3.pool_delay_max = 4;

  StreamConfig& perf_random = add("perf_random_reads");
  perf_random.pattern = Pattern::kPerfRandom;
  perf_random.mode = AddrMode::kUniform;
  perf_random.host_rate = 1.0;
  perf_random.cb_rate = 0;
  perf_random.maint_rate = 0;
  perf_random.ue_first = 0;
  perf_random.ce = 0;
  perf_random.pool_delay_max = 4;
  perf_random.measure_from = 2000;

  StreamConfig& perf_stream = add("perf_stream_reads");
  perf_stream.pattern = Pattern::kPerfStream;
  perf_stream.mode = AddrMode::kStream;
  perf_stream.host_rate = 1.0;
  perf_stream.cb_rate = 0;
  perf_stream.maint_rate = 0;
  perf_stream.ue_first = 0;
  perf_stream.ce = 0;
  perf_stream.pool_delay_max = 4;
  perf_stream.measure_from = 2000;

  StreamConfig& ccol = add("ccol_lines");
  ccol.pin_rate = 0.5;
  ccol.ccol_lines = 8;
  ccol.hot_rows = 1;
  ccol.evict_rate = 0.05;
  ccol.cb_rate = 0.02;
  ccol.maint_rate = 0.06;
  ccol.wb_wait_rate = 0.05;
  ccol.ue_first = 0.1;
  ccol.fill_ue = 0.5;

  StreamConfig& ccol_wide = add("ccol_lines_wide");
  ccol_wide.mode = AddrMode::kMixed;
  ccol_wide.host_rate = 0.8;
  ccol_wide.pin_rate = 0.3;
  ccol_wide.ccol_lines = 24;
  ccol_wide.evict_rate = 0.01;
  ccol_wide.cb_rate = 0.01;
  ccol_wide.ue_first = 0.05;
  ccol_wide.fill_ue = 0.2;

  // A lookup waits for a writeback while reads of one bank queue up
  StreamConfig& wb_wait = add("ccol_writeback_wait");
  wb_wait.hot_banks = 2;
  wb_wait.hot_rows = 4;
  wb_wait.hot_cols = 4;
  wb_wait.host_rate = 0.9;
  wb_wait.w_host_rd = 10;
  wb_wait.w_host_wr = 1;
  wb_wait.w_host_rmw = 0;
  wb_wait.cb_rate = 0.08;
  wb_wait.w_fill = 1;
  wb_wait.w_wb = 3;
  wb_wait.maint_rate = 0.01;
  wb_wait.wb_wait_rate = 0.2;
  wb_wait.wr_high = 40;
  wb_wait.wr_low = 30;

  // Requests to four lines at a rate that leaves host entries free, so that entries often arrive in the
  // cycle that the older entry of their line leaves
  StreamConfig& freed = add("freed_entry");
  freed.pattern = Pattern::kFreedEntry;
  freed.cycles = 60000;
  freed.hot_banks = 4;
  freed.hot_rows = 1;
  freed.hot_cols = 1;
  freed.host_rate = 0.1;
  freed.w_host_rd = 4;
  freed.w_host_wr = 4;
  freed.w_host_rmw = 2;
  freed.cb_rate = 0;
  freed.maint_rate = 0.02;
  freed.ue_first = 0.05;

  StreamConfig& fill_full = add("ccol_fill_full");
  fill_full.pattern = Pattern::kFillFull;
  fill_full.mode = AddrMode::kUniform;
  fill_full.host_rate = 1.0;
  fill_full.cb_rate = 0;
  fill_full.maint_rate = 0;
  fill_full.evict_rate = 0.2;
  fill_full.ue_first = 0.05;
  fill_full.fill_ue = 0.3;

  // Maintenance and raw reads under saturating host reads
  StreamConfig& maint_read = add("maint_read_urgent");
  maint_read.pattern = Pattern::kMaintRead;
  maint_read.mode = AddrMode::kUniform;
  maint_read.host_rate = 1.0;
  maint_read.cb_rate = 0;
  maint_read.maint_rate = 0.05;
  maint_read.w_scrub = 0;
  maint_read.w_migrate = 0;
  maint_read.w_maint_rd = 3;
  maint_read.w_maint_wr = 0;
  maint_read.w_raw_rd = 2;
  maint_read.w_raw_wr = 0;
  maint_read.ue_first = 0.02;

  // Batches of six migrations under saturating host reads
  StreamConfig& batch = add("migrate_batch");
  batch.pattern = Pattern::kMigrateBatch;
  batch.mode = AddrMode::kUniform;
  batch.host_rate = 1.0;
  batch.cb_rate = 0;
  batch.maint_rate = 1.0;
  batch.ue_first = 0.02;

  // Sparse requests under frequent holds, so that many of them reach an empty queue while it is held
  StreamConfig& sparse = add("hold_sparse");
  sparse.mode = AddrMode::kWide;
  sparse.host_rate = 0.04;
  sparse.cb_rate = 0;
  sparse.maint_rate = 0.01;
  sparse.hold_rate = 0.02;

  // Row hits to the bank of a check column while a read waits for its fill, with refresh at a quarter of the
  // usual rate. The maintenance source sends only the reads that the pattern asks for.
  StreamConfig& fill_hits = add("ccol_fill_under_hits");
  fill_hits.pattern = Pattern::kFillHits;
  fill_hits.host_rate = 1.0;
  fill_hits.cb_rate = 0;
  fill_hits.maint_rate = 1.0;
  fill_hits.evict_rate = 0.05;
  fill_hits.ue_first = 0;
  fill_hits.fill_ue = 0;
  fill_hits.pool_delay_max = 4;
  fill_hits.refpb_interval = 116;

  // Reads, partial writes and maintenance to the banks of the check columns, so that fills behind writebacks,
  // degraded partial writes and scrubs, and urgent maintenance reads meet the stand-in for an oldest entry
  StreamConfig& stand_in = add("ccol_stand_in_mix");
  stand_in.mode = AddrMode::kCcolBanks;
  stand_in.host_rate = 1.0;
  stand_in.w_host_rd = 8;
  stand_in.w_host_wr = 0;
  stand_in.w_host_rmw = 2;
  stand_in.cycles = 40000;
  stand_in.pin_rate = 0.02;
  stand_in.ccol_lines = 4;
  stand_in.evict_rate = 0.05;
  stand_in.cb_rate = 0;
  stand_in.maint_rate = 0.02;
  stand_in.w_migrate = 0;
  stand_in.ue_first = 0.02;
  stand_in.fill_ue = 0.5;
  stand_in.pool_delay_max = 4;

  // One read at a time to one bank under a stream of partial writes to other banks, each behind a full write of
  // its line, so that a write which a read waits on can always issue
  StreamConfig& turn = add("urgent_read_forced_turns");
  turn.pattern = Pattern::kUrgentTurn;
  turn.cycles = 12000;
  turn.host_rate = 1.0;
  turn.cb_rate = 0;
  turn.mode = AddrMode::kUniform;
  turn.maint_rate = 0.01;
  turn.w_scrub = 0;
  turn.w_migrate = 0;
  turn.w_maint_rd = 1;
  turn.w_maint_wr = 0;
  turn.w_raw_rd = 0;
  turn.w_raw_wr = 0;
  turn.ue_first = 0.02;

  // A read of another bank passes the age cap while partial writes, each queued behind a full write of its
  // line, keep the scheduler turned to writes
  StreamConfig& partial = add("urgent_read_under_partial_write_stream");
  partial.pattern = Pattern::kPartialChain;
  partial.cycles = 40000;
  partial.mode = AddrMode::kUniform;
  partial.host_rate = 1.0;
  partial.cb_rate = 0;
  partial.maint_rate = 0;
  partial.ue_first = 0;
  partial.ue_second = 0;
  partial.data_delay_max = 2;

  // A read of another row waits behind a full write of its bank that a read of the write's line every two
  // cycles keeps forwarding from
  StreamConfig& forward = add("read_behind_forward_stream");
  forward.pattern = Pattern::kForwardChain;
  forward.cycles = 30000;
  forward.mode = AddrMode::kUniform;
  forward.host_rate = 1.0;
  forward.cb_rate = 0;
  forward.maint_rate = 0;
  forward.ue_first = 0;
  forward.ue_second = 0;
  forward.data_delay_max = 2;
  return list;
}

}  // namespace
}  // namespace sched

int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::string only;
  double scale = 1.0;
  std::string trace;
  for (int k = 1; k < argc; k++) {
    if (!std::strcmp(argv[k], "--seed") && k + 1 < argc) seed = std::strtoull(argv[++k], nullptr, 10);
    else if (!std::strcmp(argv[k], "--stream") && k + 1 < argc) only = argv[++k];
    else if (!std::strcmp(argv[k], "--scale") && k + 1 < argc) scale = std::atof(argv[++k]);
    else if (!std::strcmp(argv[k], "--trace") && k + 1 < argc) trace = argv[++k];
  }

  int passed = 0, failed = 0, run = 0;
  for (sched::StreamConfig cfg : sched::streams(seed)) {
    if (!only.empty() && cfg.name != only) continue;
    cfg.cycles = int64_t(double(cfg.cycles) * scale);
    if (!trace.empty()) {
      cfg.trace_from = std::strtoll(trace.c_str(), nullptr, 10);
      const size_t colon = trace.find(':');
      cfg.trace_to = colon == std::string::npos ? cfg.trace_from : std::strtoll(trace.c_str() + colon + 1, nullptr, 10);
    }
    sched::Bench bench(cfg, argc, argv);
    bench.run();
    lk::write_coverage("sched");
    passed += bench.passed();
    failed += bench.failed();
    run++;
  }
  if (run == 0) {
    std::printf("no stream named %s\n", only.c_str());
    failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
