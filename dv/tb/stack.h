// HBM stack and PHY model of one pseudo-channel
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "addr_map.h"
#include "common.h"
#include "ols_codec.h"
#include "timing_check.h"

namespace tb {

constexpr int kPhyRl = 10;
constexpr int kPhyWl = 4;
constexpr int kColumnBits = 576;
// Cycles from a column command to its slot access, beside RL
constexpr int kCmdDelay = 3;

struct Column {
  Line data;
  uint64_t sb = 0;
  bool operator==(const Column& o) const { return data == o.data && sb == o.sb; }
};

// kRandom is the power-up state. kCodeword preloads every data column outside the carve-out with a profile-0
// codeword of random data, so that reads of lines that a test never wrote have known contents.
enum class Fill { kRandom, kCodeword };

struct DefectMap {
  std::string name;
  double ber = 0;
  uint64_t seed = 0;
  static DefectMap named(const std::string& name, double ber) { return DefectMap{name, ber, hash_string(name)}; }
};

// A leaky cell reads as 0 (kLeak0) or 1 (kLeak1) on the first read after each write, and as written after that
enum DefectKind : uint8_t { kStuck0, kStuck1, kWeak, kLeak0, kLeak1 };

struct Defect {
  uint16_t bit;
  DefectKind kind;
};

struct ReadRecord {
  int64_t cycle = 0;
  bool ue = false;
  bool corrupted = false;
  bool miscorrected = false;   // the codec returns other data without flagging it
  bool unknown = false;        // the line's inline slot is not known, so the decode cannot be predicted
  bool slot_poisoned = false;  // the cache holds the line's slot poisoned, which alone gives SLVERR
  int corrected_words = 0;     // words that the codec corrected
  int flagged_words = 0;       // words that the codec flagged uncorrectable
  Line decoded;                // data that the codec returns for this read
};

// Profile and carve-out slot of one region, as software assigned it
struct RegionProfile {
  ols::Rows128 mask;
  int slot_class = 0;
  int slot = 0;
};

// Inline slot of one data line as the check-column cache holds it
struct SlotState {
  bool known = false;
  bool poisoned = false;
  std::array<ols::Slot96, ols::kWords> bits;
};

// Commands and control outputs of the controller for one PC in one cycle
struct PhyObs {
  int row_cmd = 0, row_bank = 0, row_addr = 0;
  int col_cmd = 0, col_bank = 0, col_addr = 0;
  const Line* wdata = nullptr;
  uint64_t wsb = 0;
  bool init_req = false;
  bool upd_ack = false;
};

// Inputs driven into the controller for one PC in one cycle
struct PhyDrive {
  bool rvalid = false;
  Line rdata;
  uint64_t rsb = 0;
  bool init_done = false;
  bool upd_req = false;
};

// Profile-0 check bits of one column: rows 0 to 31 of each word
uint64_t sideband_of(const Line& data);

class StackModel {
 public:
  StackModel(int pc, uint64_t seed);

  // Configuration
  void set_fill(Fill fill, uint64_t seed);
  Fill fill() const { return fill_; }
  void set_defects(const DefectMap& map) {
    defects_ = map;
    defect_cache_.clear();
  }
  void set_carve_k(int k) { carve_k_ = k; }
  int carve_k() const { return carve_k_; }

  // Region table: a region whose mask is profile 0 has no check column
  void set_region(int region, const ols::Rows128& mask, int slot);
  const RegionProfile* region_of(uint32_t key) const;
  // A migrating region's lines are bound to the old or the new profile line by line, which the model does not
  // follow: their reads are not predicted and their slots not tracked until the migration ends
  void set_migrating(int region, bool migrating);
  bool migrating(uint32_t key) const { return !migrating_.empty() && migrating_.count(int((key >> 8) & 0x3ff)); }
  bool in_carve_out(uint32_t key) const { return ((key >> 4) & 0x3fff) >> 4 >= uint32_t(1024 - carve_k_); }
  // Check column of a data line in a degraded region, and the line's position in it
  uint32_t ccol_of(uint32_t key, int* position = nullptr) const;
  // Data lines that a check column holds, by position; empty when no region's slot covers it
  std::vector<uint32_t> ccol_lines(uint32_t ccol) const;
  const SlotState* slot_state(uint32_t key) const {
    auto it = slots_.find(key);
    return it == slots_.end() ? nullptr : &it->second;
  }
  // Check columns whose latest slot write no writeback has covered yet, as the cache holds them
  size_t dirty_ccols() const { return dirty_.size(); }
  int64_t last_ccol_write() const { return last_ccol_write_; }
  // Last RD or WR of a data line outside the carve-out
  int64_t last_data_column() const { return last_data_column_; }
  // Fail an SRE while a check column is dirty
  bool check_sre_clean = false;
  // Forget the slots of a region's lines, or set them to the all-zero slots of the zero fill
  void forget_slots(int region);
  void zero_slots(int region);
  void invalidate_slot(int slot, int slot_class);
  int64_t ccol_reads() const { return ccol_reads_; }
  int64_t ccol_writes() const { return ccol_writes_; }
  int64_t ccol_failed_fills() const { return ccol_failed_fills_; }
  int64_t degraded_reads() const { return degraded_reads_; }
  void add_stuck(uint32_t key, int bit, bool value);
  void add_defect(uint32_t key, const Defect& defect) { directed_stuck_[key].push_back(defect); }
  // Raw columns of the march and the zero fill: stored and read without code checks or decode
  void set_raw(bool raw) { raw_ = raw; }
  bool raw() const { return raw_; }
  // Flip bits on the next reads of one column only
  void add_transient(uint32_t key, const std::vector<int>& bits, int reads = 1);
  void clear_transient(uint32_t key) { transients_.erase(key); }
  void set_init_delay(int lo, int hi) {
    init_delay_lo_ = lo;
    init_delay_hi_ = hi;
  }

  // PHY update requests: one at a given cycle, or at random
  void request_update(int64_t at_cycle, int hold);
  void random_updates(int64_t mean_gap, int hold_lo, int hold_hi);
  bool update_idle() const { return upd_state_ == kUpdIdle && upd_at_ == kNever; }
  int64_t last_ack_cycle() const { return upd_ack_cycle_; }

  // Per cycle
  void drive(int64_t cycle, PhyDrive& out);
  void observe(int64_t cycle, const PhyObs& obs, int temp);
  void reset_asserted(int64_t cycle);
  void reset_released(int64_t cycle);
  bool in_reset() const { return in_reset_; }

  // Storage
  Column fill_value(uint32_t key) const;
  // Whether a never-written line reads back as fill_value
  bool fill_known(uint32_t key) const;
  Column peek(uint32_t key) const;
  bool written(uint32_t key) const { return mem_.count(key) != 0; }
  bool poisoned(uint32_t key) const;
  void poke(uint32_t key, const Column& column) { mem_[key] = column; }
  const std::deque<ReadRecord>* read_log(uint32_t key) const;
  const std::vector<Defect>& defects(uint32_t key);
  size_t columns_written() const { return mem_.size(); }
  int64_t reads() const { return reads_; }
  int64_t corrupted_reads() const { return corrupted_reads_; }
  int64_t ue_reads() const { return ue_reads_; }
  int64_t miscorrected_reads() const { return miscorrected_reads_; }
  int64_t writes_to(uint32_t key) const {
    auto it = write_count_.find(key);
    return it == write_count_.end() ? 0 : it->second;
  }
  bool reads_in_flight() const { return !returns_.empty(); }
  int64_t last_write_cycle(uint32_t key) const {
    auto it = last_write_.find(key);
    return it == last_write_.end() ? kNever : it->second;
  }

  TimingChecker& checker() { return checker_; }
  const TimingChecker& checker() const { return checker_; }

  // Called at every WR with the column key and whether a word was poisoned
  std::function<void(int pc, uint32_t key, int64_t cycle, bool poisoned)> on_write;
  // Called at every RD of a data line with its slot class and decode outcome (an Outcome, or -1 when the
  // decode is not predicted)
  std::function<void(int pc, uint32_t key, int slot_class, int outcome)> on_data_read;
  // Called at a RD whose injected errors the codec miscorrects
  std::function<void(int pc, uint32_t key, int64_t cycle)> on_miscorrect;

 private:
  enum UpdState { kUpdIdle, kUpdReq, kUpdAcked };

  struct PendingWrite {
    int64_t cycle;
    uint32_t key;
    Column column;
  };
  struct PendingRead {
    int64_t cycle;
    Column column;
  };

  void apply_writes(int64_t cycle);
  void column_read(int64_t cycle, uint32_t key);
  void column_write(int64_t cycle, uint32_t key, const PhyObs& obs);
  void ccol_read(int64_t cycle, uint32_t key, const ols::Result& result);
  void ccol_write(int64_t cycle, uint32_t key, const Column& column);
  void degraded_write(int64_t cycle, uint32_t key, const RegionProfile& region, const Column& column);
  void cover_ccol_use(uint32_t ccol, int slot_class, bool write);
  static std::string cover_name(int slot_class, const char* event);

  int pc_;
  Rng rng_;
  Fill fill_ = Fill::kRandom;
  uint64_t fill_seed_ = 0;
  DefectMap defects_;
  std::unordered_map<uint32_t, std::vector<Defect>> defect_cache_;
  std::unordered_map<uint32_t, std::vector<Defect>> directed_stuck_;
  struct Transient {
    std::vector<int> bits;
    int reads;
  };
  std::unordered_map<uint32_t, Transient> transients_;
  int carve_k_ = 0;
  bool raw_ = false;
  std::unordered_set<int> migrating_;

  std::unordered_map<int, RegionProfile> regions_;
  std::unordered_map<uint32_t, SlotState> slots_;
  // Slot states replaced lately, with the cycle of the write that replaced each, which a writeback may still see
  std::unordered_map<uint32_t, std::deque<std::pair<int64_t, SlotState>>> slots_before_;
  std::unordered_map<uint32_t, int> ccol_ue_streak_;
  std::unordered_map<uint32_t, int64_t> ccol_last_read_;
  std::unordered_set<uint32_t> fresh_fills_;
  std::unordered_map<uint32_t, int64_t> dirty_;
  int64_t last_ccol_write_ = kNever;
  int64_t last_data_column_ = kNever;
  int last_dir_ = -1;
  int64_t ccol_reads_ = 0;
  int64_t ccol_writes_ = 0;
  int64_t ccol_failed_fills_ = 0;
  int64_t degraded_reads_ = 0;

  std::unordered_map<uint32_t, Column> mem_;
  std::unordered_map<uint32_t, std::deque<ReadRecord>> read_log_;
  std::unordered_map<uint32_t, int> ue_since_write_;
  std::unordered_map<uint32_t, int64_t> write_count_;
  std::unordered_map<uint32_t, int64_t> last_write_;
  std::deque<PendingWrite> writes_;
  std::deque<PendingRead> returns_;
  int64_t reads_ = 0;
  int64_t corrupted_reads_ = 0;
  int64_t ue_reads_ = 0;
  int64_t miscorrected_reads_ = 0;

  bool in_reset_ = true;
  int init_delay_lo_ = 4;
  int init_delay_hi_ = 40;
  int64_t init_done_at_ = kNever;
  bool init_done_ = false;

  UpdState upd_state_ = kUpdIdle;
  int64_t upd_at_ = kNever;
  int upd_hold_ = 0;
  int64_t upd_drop_at_ = 0;
  int64_t upd_ack_cycle_ = kNever;
  int64_t random_gap_ = 0;
  int random_hold_lo_ = 1;
  int random_hold_hi_ = kPhyUpdMax;

  TimingChecker checker_;
};

}  // namespace tb
